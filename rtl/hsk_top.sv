// Hornshark-SUL link endpoint: one instance per port.
// Fabric requests enter ingress, wait in the shaper's partition queues and leave
// through tx; peers' requests arrive at rx, pass the guard and execute at the
// target, whose responses leave through tx again. Responses from peers return
// through rx into complete, which answers the fabric in AXI ID order.
module hsk_top
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = hsk_pkg::fab_req_t,
    parameter type fab_rsp_t = hsk_pkg::fab_rsp_t,
    parameter type hbm_req_t = hsk_pkg::hbm_req_t,
    parameter type hbm_rsp_t = hsk_pkg::hbm_rsp_t,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t,
    parameter type apb_req_t = hsk_pkg::apb_req_t,
    parameter type apb_rsp_t = hsk_pkg::apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // fabric AXI4 slave
    input  fab_req_t  fab_req_i,
    output fab_rsp_t  fab_rsp_o,
    // HBM AXI5 master
    output hbm_req_t  hbm_req_o,
    input  hbm_rsp_t  hbm_rsp_i,
    // MAC streams
    output axis_req_t mac_tx_req_o,
    input  axis_rsp_t mac_tx_rsp_i,
    input  axis_req_t mac_rx_req_i,
    output axis_rsp_t mac_rx_rsp_o,
    // configuration
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  // configuration
  csr_cfg_t cfg;
  fab_win_wr_t win_wr;
  guard_commit_t guard_commit;
  logic guard_busy;

  // fault reports
  logic ingress_fault_valid;
  fault_t ingress_fault;
  logic shaper_fault_valid;
  fault_t shaper_fault;
  logic guard_fault_valid;
  fault_t guard_fault;
  logic complete_fault_valid;
  fault_t complete_fault;
  logic tx_fault_valid;
  fault_t tx_fault;

  // link counter events and the restart command
  tx_count_t tx_count;
  rx_count_t rx_count;
  peer_event_t peer_restart;

  // send-stream generations and abandonments
  stream_gen_t [MaxPeers-1:0] stream_gen;
  peer_event_t abandon;

  // shaping settings from the CSR
  hsk_shaper_pkg::acl_commit_t acl_commit;
  hsk_shaper_pkg::bucket_commit_t bucket_commit;
  hsk_shaper_pkg::cap_commit_t cap_commit;

  // ingress to shaper
  logic enq_valid;
  logic enq_ready;
  shp_enq_t enq;
  logic wdone_valid;
  logic [WrTagW-1:0] wdone_wtag;
  logic wdone_mapped;

  // ingress to complete
  logic cpl_rd_alloc_valid;
  cpl_alloc_t cpl_rd_alloc;
  logic cpl_wr_alloc_valid;
  cpl_alloc_t cpl_wr_alloc;
  logic tag_free_rd_valid;
  logic [RdTagW-1:0] tag_free_rd_tag;
  logic tag_free_wr_valid;
  logic [WrTagW-1:0] tag_free_wr_tag;

  // shaper to tx
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic [MaxPeers-1:0] peer_blocked;
  logic [MaxPeers-1:0] peer_wanted;

  // local errors to complete
  logic shaper_lerr_valid;
  cpl_lerr_t shaper_lerr;
  logic tx_lerr_valid;
  cpl_lerr_t tx_lerr;

  // tx reads of the request table and write-data buffer
  logic desc_rd_valid;
  logic [QidW-1:0] desc_rd_qid;
  req_desc_t desc_rd;
  logic [SlotsPerBlock:0] wdb_rd_valid;
  logic [SlotsPerBlock:0][WrTagW-1:0] wdb_rd_wtag;
  logic [SlotsPerBlock:0][SlotW-1:0] wdb_rd_data;

  // target responses to tx
  logic rsp_valid;
  logic rsp_ready;
  rsp_desc_t rsp;
  logic [SlotsPerBlock-1:0] rsb_rd_valid;
  logic [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit;
  logic [SlotsPerBlock-1:0][SlotW-1:0] rsb_rd_data;
  logic rsp_release_valid;
  logic [RspUnitW-1:0] rsp_release_unit;

  // link state between rx and tx
  logic [PeerW-1:0] link_peer;
  link_state_t link_state;
  logic [MaxPeers-1:0] ack_pending;
  logic ack_next_valid;
  logic [PeerW-1:0] ack_next_peer;
  logic [MaxPeers-1:0] sess_up;
  logic ack_sent_valid;
  logic [PeerW-1:0] ack_sent_peer;
  logic ack_in_valid;
  ack_in_t ack_in;
  logic sess_answer_valid;
  logic [PeerW-1:0] sess_answer_peer;
  logic sess_restart_valid;
  logic [PeerW-1:0] sess_restart_peer;
  logic peer_down_valid;
  logic [PeerW-1:0] peer_down_peer;
  logic link_restart_valid;
  logic [PeerW-1:0] link_restart_peer;

  // rx to complete
  logic rsp_hdr_valid;
  cpl_rsp_t rsp_hdr;
  logic rsp_hdr_ok;
  logic rsp_fend_valid;
  logic rsp_fend_accept;
  rdb_wr_t [SlotsPerBlock-1:0] rdb_wr;

  // rx to guard, port 0 for reads and port 1 for writes
  logic [1:0] guard_req_valid;
  guard_req_t [1:0] guard_req;
  logic [1:0] guard_rsp_valid;
  guard_rsp_t [1:0] guard_rsp;
  logic frame_boundary;
  logic guard_hold;
  logic [2**EpochW-1:0] epoch_busy;

  // rx to target
  logic rd_elem_valid;
  tgt_rd_elem_t rd_elem;
  logic wr_elem_valid;
  tgt_wr_elem_t wr_elem;
  logic fend_valid;
  tgt_fend_t fend;
  logic fdec_valid;
  tgt_fend_t fdec;
  tgt_refusal_t rx_refusal;
  tgt_rsv_t rsv;
  tgt_count_t tgt_count;
  tgt_claim_t tgt_claim;
  logic land_rd_valid;
  logic [LandLineW-1:0] land_rd_line;
  logic land_rd_ready;
  land_line_t land_rd_data;

  // fabric response halves: ingress drives only the ready fields, complete only R and B
  // verilator lint_off UNUSEDSIGNAL
  fab_rsp_t ingress_fab_rsp;
  // verilator lint_on UNUSEDSIGNAL
  fab_rsp_t complete_fab_rsp;

  // A session restart from either side clears complete's stale generations for that peer. tx never
  // marks a peer down in the cycle of a session restart from rx.
  assign link_restart_valid = sess_restart_valid || peer_down_valid;
  assign link_restart_peer  = sess_restart_valid ? sess_restart_peer : peer_down_peer;

  always_comb begin
    fab_rsp_o = complete_fab_rsp;
    fab_rsp_o.aw_ready = ingress_fab_rsp.aw_ready;
    fab_rsp_o.ar_ready = ingress_fab_rsp.ar_ready;
    fab_rsp_o.w_ready = ingress_fab_rsp.w_ready;
  end

  hsk_csr #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i,
      .rst_ni,
      .apb_req_i,
      .apb_rsp_o,
      .irq_o,
      .cfg_o(cfg),
      .win_wr_o(win_wr),
      .guard_commit_o(guard_commit),
      .guard_busy_i(guard_busy),
      .sess_up_i(sess_up),
      .tx_count_i(tx_count),
      .rx_count_i(rx_count),
      .tgt_count_i(tgt_count),
      .restart_o(peer_restart),
      .ingress_fault_valid_i(ingress_fault_valid),
      .ingress_fault_i(ingress_fault),
      .shaper_fault_valid_i(shaper_fault_valid),
      .shaper_fault_i(shaper_fault),
      .guard_fault_valid_i(guard_fault_valid),
      .guard_fault_i(guard_fault),
      .complete_fault_valid_i(complete_fault_valid),
      .complete_fault_i(complete_fault),
      .tx_fault_valid_i(tx_fault_valid),
      .tx_fault_i(tx_fault),
      .acl_commit_o(acl_commit),
      .bucket_commit_o(bucket_commit),
      .cap_commit_o(cap_commit)
  );

  hsk_ingress #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t),
      .fab_rsp_t(fab_rsp_t)
  ) u_ingress (
      .clk_i,
      .rst_ni,
      .fab_req_i,
      .fab_rsp_o(ingress_fab_rsp),
      .win_wr_i(win_wr),
      .enq_valid_o(enq_valid),
      .enq_ready_i(enq_ready),
      .enq_o(enq),
      .wdone_valid_o(wdone_valid),
      .wdone_wtag_o(wdone_wtag),
      .wdone_mapped_o(wdone_mapped),
      .cpl_rd_alloc_valid_o(cpl_rd_alloc_valid),
      .cpl_rd_alloc_o(cpl_rd_alloc),
      .cpl_wr_alloc_valid_o(cpl_wr_alloc_valid),
      .cpl_wr_alloc_o(cpl_wr_alloc),
      .tag_free_rd_valid_i(tag_free_rd_valid),
      .tag_free_rd_tag_i(tag_free_rd_tag),
      .tag_free_wr_valid_i(tag_free_wr_valid),
      .tag_free_wr_tag_i(tag_free_wr_tag),
      .desc_rd_valid_i(desc_rd_valid),
      .desc_rd_qid_i(desc_rd_qid),
      .desc_rd_o(desc_rd),
      .wdb_rd_valid_i(wdb_rd_valid),
      .wdb_rd_wtag_i(wdb_rd_wtag),
      .wdb_rd_data_o(wdb_rd_data),
      .fault_valid_o(ingress_fault_valid),
      .fault_o(ingress_fault),
      .acl_commit_i(acl_commit),
      .cap_commit_i(cap_commit),
      .stream_gen_i(stream_gen),
      .abandon_i(abandon)
  );

  hsk_shaper #(
      .Cfg(Cfg)
  ) u_shaper (
      .clk_i,
      .rst_ni,
      .enq_valid_i(enq_valid),
      .enq_ready_o(enq_ready),
      .enq_i(enq),
      .wdone_valid_i(wdone_valid && wdone_mapped),
      .wdone_wtag_i(wdone_wtag),
      .grant_valid_o(grant_valid),
      .grant_ready_i(grant_ready),
      .grant_o(grant),
      .peer_blocked_i(peer_blocked),
      .peer_wanted_o(peer_wanted),
      .lerr_valid_o(shaper_lerr_valid),
      .lerr_o(shaper_lerr),
      .fault_valid_o(shaper_fault_valid),
      .fault_o(shaper_fault),
      .bucket_commit_i(bucket_commit)
  );

  hsk_tx #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_tx (
      .clk_i,
      .rst_ni,
      .cfg_i(cfg),
      .mac_tx_req_o,
      .mac_tx_rsp_i,
      .grant_valid_i(grant_valid),
      .grant_ready_o(grant_ready),
      .grant_i(grant),
      .peer_blocked_o(peer_blocked),
      .peer_wanted_i(peer_wanted),
      .desc_rd_valid_o(desc_rd_valid),
      .desc_rd_qid_o(desc_rd_qid),
      .desc_rd_i(desc_rd),
      .wdb_rd_valid_o(wdb_rd_valid),
      .wdb_rd_wtag_o(wdb_rd_wtag),
      .wdb_rd_data_i(wdb_rd_data),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_o(rsp_ready),
      .rsp_i(rsp),
      .rsb_rd_valid_o(rsb_rd_valid),
      .rsb_rd_unit_o(rsb_rd_unit),
      .rsb_rd_data_i(rsb_rd_data),
      .rsp_release_valid_o(rsp_release_valid),
      .rsp_release_unit_o(rsp_release_unit),
      .link_peer_o(link_peer),
      .link_state_i(link_state),
      .ack_pending_i(ack_pending),
      .ack_next_valid_i(ack_next_valid),
      .ack_next_peer_i(ack_next_peer),
      .sess_up_i(sess_up),
      .ack_sent_valid_o(ack_sent_valid),
      .ack_sent_peer_o(ack_sent_peer),
      .ack_in_valid_i(ack_in_valid),
      .ack_in_i(ack_in),
      .sess_answer_valid_i(sess_answer_valid),
      .sess_answer_peer_i(sess_answer_peer),
      .sess_restart_valid_i(sess_restart_valid),
      .sess_restart_peer_i(sess_restart_peer),
      .peer_down_valid_o(peer_down_valid),
      .peer_down_peer_o(peer_down_peer),
      .restart_cmd_i(peer_restart),
      .abandon_o(abandon),
      .stream_gen_o(stream_gen),
      .count_o(tx_count),
      .lerr_valid_o(tx_lerr_valid),
      .lerr_o(tx_lerr),
      .fault_valid_o(tx_fault_valid),
      .fault_o(tx_fault)
  );

  hsk_rx #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_rx (
      .clk_i,
      .rst_ni,
      .cfg_i(cfg),
      .mac_rx_req_i,
      .mac_rx_rsp_o,
      .link_peer_i(link_peer),
      .link_state_o(link_state),
      .ack_pending_o(ack_pending),
      .ack_next_valid_o(ack_next_valid),
      .ack_next_peer_o(ack_next_peer),
      .sess_up_o(sess_up),
      .ack_sent_valid_i(ack_sent_valid),
      .ack_sent_peer_i(ack_sent_peer),
      .ack_in_valid_o(ack_in_valid),
      .ack_in_o(ack_in),
      .sess_answer_valid_o(sess_answer_valid),
      .sess_answer_peer_o(sess_answer_peer),
      .sess_restart_valid_o(sess_restart_valid),
      .sess_restart_peer_o(sess_restart_peer),
      .peer_down_valid_i(peer_down_valid),
      .peer_down_peer_i(peer_down_peer),
      .rsp_hdr_valid_o(rsp_hdr_valid),
      .rsp_hdr_o(rsp_hdr),
      .rsp_hdr_ok_i(rsp_hdr_ok),
      .rsp_fend_valid_o(rsp_fend_valid),
      .rsp_fend_accept_o(rsp_fend_accept),
      .rdb_wr_o(rdb_wr),
      .guard_req_valid_o(guard_req_valid),
      .guard_req_o(guard_req),
      .guard_rsp_valid_i(guard_rsp_valid),
      .guard_rsp_i(guard_rsp),
      .guard_hold_i(guard_hold),
      .frame_boundary_o(frame_boundary),
      .rd_elem_valid_o(rd_elem_valid),
      .rd_elem_o(rd_elem),
      .wr_elem_valid_o(wr_elem_valid),
      .wr_elem_o(wr_elem),
      .fend_valid_o(fend_valid),
      .fend_o(fend),
      .fdec_valid_o(fdec_valid),
      .fdec_o(fdec),
      .rsv_i(rsv),
      .claim_i(tgt_claim),
      .refusal_o(rx_refusal),
      .land_rd_valid_i(land_rd_valid),
      .land_rd_line_i(land_rd_line),
      .land_rd_ready_o(land_rd_ready),
      .land_rd_data_o(land_rd_data),
      .count_o(rx_count)
  );

  hsk_guard #(
      .Cfg(Cfg)
  ) u_guard (
      .clk_i,
      .rst_ni,
      .req_valid_i(guard_req_valid),
      .req_i(guard_req),
      .rsp_valid_o(guard_rsp_valid),
      .rsp_o(guard_rsp),
      .frame_boundary_i(frame_boundary),
      .hold_o(guard_hold),
      .commit_i(guard_commit),
      .busy_o(guard_busy),
      .epoch_busy_i(epoch_busy)
  );

  hsk_target #(
      .Cfg(Cfg),
      .hbm_req_t(hbm_req_t),
      .hbm_rsp_t(hbm_rsp_t)
  ) u_target (
      .clk_i,
      .rst_ni,
      .hbm_req_o,
      .hbm_rsp_i,
      .rd_elem_valid_i(rd_elem_valid),
      .rd_elem_i(rd_elem),
      .wr_elem_valid_i(wr_elem_valid),
      .wr_elem_i(wr_elem),
      .fdec_valid_i(fdec_valid),
      .fdec_i(fdec),
      // rx registers a frame's acknowledgement fields with its decision, so they name its source
      .fdec_src_i(ack_in.peer),
      .fend_valid_i(fend_valid),
      .fend_i(fend),
      .rsv_o(rsv),
      .claim_o(tgt_claim),
      .refusal_i(rx_refusal),
      .land_rd_valid_o(land_rd_valid),
      .land_rd_line_o(land_rd_line),
      .land_rd_ready_i(land_rd_ready),
      .land_rd_data_i(land_rd_data),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o(rsp),
      .rsb_rd_valid_i(rsb_rd_valid),
      .rsb_rd_unit_i(rsb_rd_unit),
      .rsb_rd_data_o(rsb_rd_data),
      .rsp_release_valid_i(rsp_release_valid),
      .rsp_release_unit_i(rsp_release_unit),
      .abandon_i(abandon),
      .cfg_i(cfg),
      .epoch_busy_o(epoch_busy),
      .guard_fault_valid_o(guard_fault_valid),
      .guard_fault_o(guard_fault),
      .count_o(tgt_count)
  );

  hsk_complete #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t),
      .fab_rsp_t(fab_rsp_t)
  ) u_complete (
      .clk_i,
      .rst_ni,
      .cfg_i(cfg),
      .fab_req_i,
      .fab_rsp_o(complete_fab_rsp),
      .rd_alloc_valid_i(cpl_rd_alloc_valid),
      .rd_alloc_i(cpl_rd_alloc),
      .wr_alloc_valid_i(cpl_wr_alloc_valid),
      .wr_alloc_i(cpl_wr_alloc),
      .wdone_valid_i(wdone_valid),
      .wdone_wtag_i(wdone_wtag),
      .grant_fire_i(grant_valid && grant_ready),
      .grant_i(grant),
      .shaper_lerr_valid_i(shaper_lerr_valid),
      .shaper_lerr_i(shaper_lerr),
      .tx_lerr_valid_i(tx_lerr_valid),
      .tx_lerr_i(tx_lerr),
      .tag_free_rd_valid_o(tag_free_rd_valid),
      .tag_free_rd_tag_o(tag_free_rd_tag),
      .tag_free_wr_valid_o(tag_free_wr_valid),
      .tag_free_wr_tag_o(tag_free_wr_tag),
      .rsp_hdr_valid_i(rsp_hdr_valid),
      .rsp_hdr_i(rsp_hdr),
      .rsp_hdr_ok_o(rsp_hdr_ok),
      .rsp_fend_valid_i(rsp_fend_valid),
      .rsp_fend_accept_i(rsp_fend_accept),
      .rdb_wr_i(rdb_wr),
      .sess_restart_valid_i(link_restart_valid),
      .sess_restart_peer_i(link_restart_peer),
      .abandon_i(abandon),
      .stream_gen_i(stream_gen),
      .fault_valid_o(complete_fault_valid),
      .fault_o(complete_fault)
  );

endmodule
