module hsk_tx
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  csr_cfg_t                                     cfg_i,
    // MAC TX
    output axis_req_t                                    mac_tx_req_o,
    input  axis_rsp_t                                    mac_tx_rsp_i,
    // shaper grants
    input  logic                                         grant_valid_i,
    output logic                                         grant_ready_o,
    input  grant_t                                       grant_i,
    output logic         [MaxPeers-1:0]                  peer_blocked_o,
    input  logic         [MaxPeers-1:0]                  peer_wanted_i,
    // ingress request table and write-data buffer (data on the next cycle)
    output logic                                         desc_rd_valid_o,
    output logic         [QidW-1:0]                      desc_rd_qid_o,
    input  req_desc_t                                    desc_rd_i,
    output logic         [SlotsPerBlock:0]               wdb_rd_valid_o,
    output logic         [SlotsPerBlock:0][  WrTagW-1:0] wdb_rd_wtag_o,
    input  logic         [SlotsPerBlock:0][   SlotW-1:0] wdb_rd_data_i,
    // target responses and response data buffer (data on the next cycle)
    input  logic                                         rsp_valid_i,
    output logic                                         rsp_ready_o,
    input  rsp_desc_t                                    rsp_i,
    output logic         [SlotsPerBlock-1:0]             rsb_rd_valid_o,
    output logic         [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_o,
    input  logic         [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_i,
    output logic                                         rsp_release_valid_o,
    output logic         [RspUnitW-1:0]                  rsp_release_unit_o,
    // link state from rx
    output logic         [PeerW-1:0]                     link_peer_o,
    input  link_state_t                                  link_state_i,
    input  logic         [MaxPeers-1:0]                  ack_pending_i,
    input  logic         [MaxPeers-1:0]                  sess_up_i,
    output logic                                         ack_sent_valid_o,
    output logic         [PeerW-1:0]                     ack_sent_peer_o,
    input  logic                                         ack_in_valid_i,
    input  ack_in_t                                      ack_in_i,
    input  logic                                         sess_answer_valid_i,
    input  logic         [PeerW-1:0]                     sess_answer_peer_i,
    input  logic                                         sess_restart_valid_i,
    input  logic         [PeerW-1:0]                     sess_restart_peer_i,
    output logic                                         peer_down_valid_o,
    output logic         [PeerW-1:0]                     peer_down_peer_o,
    // complete
    output logic                                         lerr_valid_o,
    output cpl_lerr_t                                    lerr_o,
    // fault log
    output logic                                         fault_valid_o,
    output fault_t                                       fault_o
);
endmodule
