module hsk_rx
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  csr_cfg_t                           cfg_i,
    // MAC RX
    input  axis_req_t                          mac_rx_req_i,
    output axis_rsp_t                          mac_rx_rsp_o,
    // link state to tx
    input  logic          [PeerW-1:0]          link_peer_i,
    output link_state_t                        link_state_o,
    output logic          [MaxPeers-1:0]       ack_pending_o,
    output logic          [MaxPeers-1:0]       sess_up_o,
    input  logic                               ack_sent_valid_i,
    input  logic          [PeerW-1:0]          ack_sent_peer_i,
    output logic                               ack_in_valid_o,
    output ack_in_t                            ack_in_o,
    output logic                               sess_answer_valid_o,
    output logic          [PeerW-1:0]          sess_answer_peer_o,
    output logic                               sess_restart_valid_o,
    output logic          [PeerW-1:0]          sess_restart_peer_o,
    input  logic                               peer_down_valid_i,
    input  logic          [PeerW-1:0]          peer_down_peer_i,
    // response elements to complete
    output logic                               rsp_hdr_valid_o,
    output cpl_rsp_t                           rsp_hdr_o,
    input  logic                               rsp_hdr_ok_i,
    output logic                               rsp_fend_valid_o,
    output logic                               rsp_fend_accept_o,
    output rdb_wr_t       [SlotsPerBlock-1:0]  rdb_wr_o,
    // guard lookup
    output logic                               guard_req_valid_o,
    output guard_req_t                         guard_req_o,
    input  logic                               guard_rsp_valid_i,
    input  guard_rsp_t                         guard_rsp_i,
    output logic                               frame_boundary_o,
    // request elements to the target
    output logic                               rd_elem_valid_o,
    output tgt_rd_elem_t                       rd_elem_o,
    output logic                               wr_elem_valid_o,
    output tgt_wr_elem_t                       wr_elem_o,
    output logic                               fend_valid_o,
    output tgt_fend_t                          fend_o,
    input  tgt_rsv_t                           rsv_i,
    // landing buffer read by the target (data on the next cycle)
    input  logic                               land_rd_valid_i,
    input  logic          [LandLineW-1:0]      land_rd_line_i,
    output logic                               land_rd_ready_o,
    output land_line_t                         land_rd_data_o
);
endmodule
