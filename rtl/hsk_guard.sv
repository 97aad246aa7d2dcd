module hsk_guard
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // lookup, result two cycles later
    input  logic                      req_valid_i,
    input  guard_req_t                req_i,
    output logic                      rsp_valid_o,
    output guard_rsp_t                rsp_o,
    // table swap point
    input  logic                      frame_boundary_i,
    // staged rows from the CSR
    input  guard_commit_t             commit_i,
    output logic                      busy_o,
    // accesses in flight per epoch, from the target
    input  logic       [2**EpochW-1:0] epoch_busy_i
);
endmodule
