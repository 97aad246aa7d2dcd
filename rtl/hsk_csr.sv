module hsk_csr
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = hsk_pkg::apb_req_t,
    parameter type apb_rsp_t = hsk_pkg::apb_rsp_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // APB4 slave
    input  apb_req_t            apb_req_i,
    output apb_rsp_t            apb_rsp_o,
    output logic                irq_o,
    // configuration
    output csr_cfg_t            cfg_o,
    output fab_win_wr_t         win_wr_o,
    output guard_commit_t       guard_commit_o,
    input  logic                guard_busy_i,
    // status
    input  logic [MaxPeers-1:0] sess_up_i,
    // fault reports
    input  logic                ingress_fault_valid_i,
    input  fault_t              ingress_fault_i,
    input  logic                shaper_fault_valid_i,
    input  fault_t              shaper_fault_i,
    input  logic                guard_fault_valid_i,
    input  fault_t              guard_fault_i,
    input  logic                complete_fault_valid_i,
    input  fault_t              complete_fault_i,
    input  logic                tx_fault_valid_i,
    input  fault_t              tx_fault_i
);
endmodule
