module hsk_shaper
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // ingress
    input  logic                enq_valid_i,
    output logic                enq_ready_o,
    input  shp_enq_t            enq_i,
    input  logic                wdone_valid_i,
    input  logic [  WrTagW-1:0] wdone_wtag_i,
    // tx
    output logic                grant_valid_o,
    input  logic                grant_ready_i,
    output grant_t              grant_o,
    input  logic [MaxPeers-1:0] peer_blocked_i,
    output logic [MaxPeers-1:0] peer_wanted_o,
    // complete
    output logic                lerr_valid_o,
    output cpl_lerr_t           lerr_o,
    // fault log
    output logic                fault_valid_o,
    output fault_t              fault_o
);
endmodule
