// Link transmitter: front end, element fetch, frame packer, replay control and session send side.
//
// We build one frame at a time for one peer and class and stream it to the MAC as it is built.
// Sequenced frames stay in the replay buffer until acknowledged and are replayed go-back-N.
module hsk_tx
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type axis_req_t = hsk_pkg::axis_req_t,
    parameter type axis_rsp_t = hsk_pkg::axis_rsp_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  csr_cfg_t                                      cfg_i,
    // MAC TX
    output axis_req_t                                     mac_tx_req_o,
    input  axis_rsp_t                                     mac_tx_rsp_i,
    // shaper grants
    input  logic                                          grant_valid_i,
    output logic                                          grant_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // kind and partition come again with the descriptor
    input  grant_t                                        grant_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [     MaxPeers-1:0]               peer_blocked_o,
    input  logic        [     MaxPeers-1:0]               peer_wanted_i,
    // ingress request table and write-data buffer (data on the next cycle)
    output logic                                          desc_rd_valid_o,
    output logic        [         QidW-1:0]               desc_rd_qid_o,
    input  req_desc_t                                     desc_rd_i,
    output logic        [  SlotsPerBlock:0]               wdb_rd_valid_o,
    output logic        [  SlotsPerBlock:0][  WrTagW-1:0] wdb_rd_wtag_o,
    input  logic        [  SlotsPerBlock:0][   SlotW-1:0] wdb_rd_data_i,
    // target responses and response data buffer (data on the next cycle)
    input  logic                                          rsp_valid_i,
    output logic                                          rsp_ready_o,
    input  rsp_desc_t                                     rsp_i,
    output logic        [SlotsPerBlock-1:0]               rsb_rd_valid_o,
    output logic        [SlotsPerBlock-1:0][RspUnitW-1:0] rsb_rd_unit_o,
    input  logic        [SlotsPerBlock-1:0][   SlotW-1:0] rsb_rd_data_i,
    output logic                                          rsp_release_valid_o,
    output logic        [     RspUnitW-1:0]               rsp_release_unit_o,
    // link state from rx
    output logic        [        PeerW-1:0]               link_peer_o,
    input  link_state_t                                   link_state_i,
    input  logic        [     MaxPeers-1:0]               ack_pending_i,
    input  logic                                          ack_next_valid_i,
    input  logic        [        PeerW-1:0]               ack_next_peer_i,
    input  logic        [     MaxPeers-1:0]               sess_up_i,
    output logic                                          ack_sent_valid_o,
    output logic        [        PeerW-1:0]               ack_sent_peer_o,
    input  logic                                          ack_in_valid_i,
    input  ack_in_t                                       ack_in_i,
    input  logic                                          sess_answer_valid_i,
    input  logic        [        PeerW-1:0]               sess_answer_peer_i,
    input  logic                                          sess_restart_valid_i,
    input  logic        [        PeerW-1:0]               sess_restart_peer_i,
    output logic                                          peer_down_valid_o,
    output logic        [        PeerW-1:0]               peer_down_peer_o,
    // sessions: restart command from csr, abandonment to complete and target, generations to ingress
    input  peer_event_t                                   restart_cmd_i,
    output peer_event_t                                   abandon_o,
    output stream_gen_t [     MaxPeers-1:0]               stream_gen_o,
    // counter events to csr
    output tx_count_t                                     count_o,
    // complete
    output logic                                          lerr_valid_o,
    output cpl_lerr_t                                     lerr_o,
    // fault log
    output logic                                          fault_valid_o,
    output fault_t                                        fault_o
);

  localparam int unsigned NumPeers = Cfg.NumPeers;
  localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1;
  localparam int unsigned NumStreams = 2 * NumPeers;
  localparam int unsigned StreamW = PeerIdxW + 1;
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned InflightW = $clog2(FetchDepth + 1);
  localparam int unsigned ElemSlots = 2 + SlotsPerBlock;
  localparam int unsigned LineW = $clog2(Cfg.NumReplayLines);
  localparam int unsigned LineCountW = $clog2(Cfg.NumReplayLines + 1);

  // replay control
  logic [1:0][LineCountW-1:0] avail;
  logic [NumStreams-1:0] win_ok;
  logic [InflightW-1:0] inflight;
  logic start_valid;
  logic start_cancel;
  logic [StreamW-1:0] start_stream;
  logic [Cfg.SeqW-1:0] start_seq;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic beat_long;
  logic [DataW-1:0] beat_data;
  logic release_valid;
  logic release_rsp;
  logic [6:0] release_lines;
  logic [1:0] beat_slots;
  logic [NumStreams-1:0] hold;
  logic [NumPeers-1:0] expired;
  logic [NumPeers-1:0] expiry;

  // replay frames
  logic rp_active;
  logic [StreamW-1:0] rp_stream;
  logic rp_valid;
  logic rp_long;
  logic [Cfg.SeqW-1:0] rp_seq;
  logic [LineW-1:0] rp_line;
  logic rp_start;
  logic rp_read;
  logic [LineW-1:0] rp_next;
  logic rp_eof;
  logic [1:0] rp_slots;
  logic [DataW-1:0] rp_data;

  // replay buffer
  logic alloc_valid;
  logic [LineW-1:0] alloc_line;
  logic alloc_eof;
  logic link_valid;
  logic [LineW-1:0] link_line;
  logic free_valid;
  logic [LineW-1:0] free_line;
  logic [LineCountW-1:0] free_count;
  logic [LineW-1:0] look_line;
  logic [LineW-1:0] look_next;
  logic look_eof;

  // front end
  logic take_valid;
  logic take_rsp;
  fclass_e take_class;
  logic take_first;
  logic [PeerW-1:0] take_peer;
  logic [3:0] take_slots;
  logic [1:0] take_rsv;
  logic [StreamGenW-1:0] take_gen;
  logic take_lerr;
  logic rsp_first;

  // fetch and packer
  logic fetch_room;
  logic void_valid;
  logic [QidW-1:0] void_qid;
  logic stage_valid;
  logic [PeerW-1:0] stage_peer;
  fclass_e stage_class;
  logic stage_follows;
  logic elem_valid;
  logic elem_ready;
  logic elem_more;
  logic [PeerW-1:0] elem_peer;
  fclass_e elem_class;
  logic elem_first;
  logic [3:0] elem_slots;
  logic [1:0] elem_rsv;
  logic elem_void;
  logic [StreamGenW-1:0] elem_gen;
  logic elem_skip;
  logic [ElemSlots-1:0][SlotW-1:0] elem_data;
  logic pack_choice;
  logic [PeerW-1:0] pack_choice_peer;
  logic pack_choice_later;
  logic pack_ctrl_start;

  // timers and control frames
  logic rtx_tick;
  logic backoff_tick;
  logic spacing_tick;
  logic ctrl_valid;
  logic [PeerIdxW-1:0] ctrl_peer;
  logic ctrl_alone;
  logic ctrl_young;
  logic ctrl_recent;
  logic ctrl_pending;
  logic ctrl_due_other;
  logic [NumPeers-1:0] ctrl_late;
  logic [NumPeers-1:0] ctrl_owed;
  logic [NumPeers-1:0][AckAgeW-1:0] ctrl_age;
  logic mac_stall;
  logic [NumPeers-1:0] probes_out;

  // sessions
  logic restart_valid;
  logic [PeerW-1:0] restart_peer;
  logic own_restart;
  logic [PeerIdxW-1:0] own_restart_peer;
  logic [NumPeers-1:0] down;
  logic [NumPeers-1:0][StreamGenW-1:0] gen;
  logic [NumPeers-1:0] sess_ok;
  logic [MaxPeers-1:0] sess_ok_wide;

  // The stream timers hold while the link is disabled, so that nothing expires into a replay or
  // toward giving a peer up while no frame may be sent.
  logic timer_tick;
  assign timer_tick = rtx_tick && cfg_i.link_en;

  // A peer that is down counts as out of session until its session comes up again.
  assign sess_ok = sess_up_i[NumPeers-1:0] & ~down;
  always_comb begin
    sess_ok_wide = '0;
    sess_ok_wide[NumPeers-1:0] = sess_ok;
  end

  // An element taken before its peer's last abandonment is never sent.
  assign elem_skip = elem_void || elem_gen != gen[PeerIdxW'(elem_peer)];

  hsk_tx_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .link_en_i      (cfg_i.link_en),
      .grant_valid_i,
      .grant_ready_o,
      .grant_i,
      .rsp_valid_i,
      .rsp_ready_o,
      .rsp_i,
      .sess_ok_i      (sess_ok_wide),
      .down_i         (down),
      .win_ok_i       (win_ok),
      .hold_i         (hold),
      .avail_i        (avail),
      .gen_i          (gen),
      .abandon_valid_i(abandon_o.valid),
      .abandon_peer_i (abandon_o.peer),
      .fetch_room_i   (fetch_room),
      .void_valid_i   (void_valid),
      .rp_start_i     (rp_start),
      .rp_read_i      (rp_read),
      .rp_rsp_i       (rp_stream[0]),
      .ctrl_start_i   (pack_ctrl_start),
      .take_valid_o   (take_valid),
      .take_rsp_o     (take_rsp),
      .take_class_o   (take_class),
      .take_first_o   (take_first),
      .take_peer_o    (take_peer),
      .take_slots_o   (take_slots),
      .take_rsv_o     (take_rsv),
      .take_gen_o     (take_gen),
      .take_lerr_o    (take_lerr),
      .rsp_first_o    (rsp_first)
  );

  hsk_tx_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .peer_wanted_i,
      .ack_pending_i,
      .sess_up_i,
      .sess_answer_valid_i,
      .sess_answer_peer_i,
      .down_i            (down),
      .own_restart_i     (own_restart),
      .own_restart_peer_i(own_restart_peer),
      .restart_valid_i   (restart_valid),
      .restart_peer_i    (restart_peer),
      .ack_sent_valid_i  (pack_choice),
      .ack_sent_peer_i   (pack_choice_peer),
      .ack_sent_later_i  (pack_choice_later),
      .ctrl_start_i      (pack_ctrl_start),
      .replay_peer_i     (PeerIdxW'(rp_stream[StreamW-1:1])),
      .stall_i           (mac_stall),
      .rtx_tick_o        (rtx_tick),
      .backoff_tick_o    (backoff_tick),
      .spacing_tick_o    (spacing_tick),
      .ctrl_valid_o      (ctrl_valid),
      .ctrl_peer_o       (ctrl_peer),
      .ctrl_alone_o      (ctrl_alone),
      .ctrl_young_o      (ctrl_young),
      .ctrl_recent_o     (ctrl_recent),
      .ctrl_pending_o    (ctrl_pending),
      .due_other_o       (ctrl_due_other),
      .ctrl_late_o       (ctrl_late),
      .owed_o            (ctrl_owed),
      .age_o             (ctrl_age),
      .probes_out_o      (probes_out)
  );

  hsk_tx_session #(
      .Cfg(Cfg)
  ) u_session (
      .clk_i,
      .rst_ni,
      .link_en_i         (cfg_i.link_en),
      .sess_up_i,
      .sess_restart_valid_i,
      .sess_restart_peer_i,
      .restart_cmd_i,
      .expired_i         (expired),
      .probes_out_i      (probes_out),
      .spacing_tick_i    (spacing_tick),
      .restart_valid_o   (restart_valid),
      .restart_peer_o    (restart_peer),
      .own_restart_o     (own_restart),
      .own_restart_peer_o(own_restart_peer),
      .peer_down_valid_o,
      .peer_down_peer_o,
      .down_o            (down),
      .gen_o             (gen),
      .abandon_o,
      .stream_gen_o,
      .take_lerr_i       (take_lerr),
      .grant_qid_i       (grant_i.qid),
      .void_valid_i      (void_valid),
      .void_qid_i        (void_qid),
      .lerr_valid_o,
      .lerr_o,
      .fault_valid_o,
      .fault_o,
      .expiry_i          (expiry),
      .ack_in_valid_i,
      .ack_in_i,
      .rp_start_i        (rp_start),
      .rp_peer_i         (PeerW'(rp_stream[StreamW-1:1])),
      .count_o,
      .win_ok_i          (win_ok),
      .hold_i            (hold),
      .avail_req_i       (avail[0]),
      .peer_blocked_o
  );

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------

  hsk_tx_fetch #(
      .Depth(FetchDepth)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .take_valid_i   (take_valid),
      .take_class_i   (take_class),
      .take_first_i   (take_first),
      .take_peer_i    (take_peer),
      .take_slots_i   (take_slots),
      .take_rsv_i     (take_rsv),
      .take_gen_i     (take_gen),
      .take_qid_i     (grant_i.qid),
      .take_rsp_i     (rsp_i),
      .room_o         (fetch_room),
      .inflight_o     (inflight),
      .void_valid_o   (void_valid),
      .void_qid_o     (void_qid),
      .stage_valid_o  (stage_valid),
      .stage_peer_o   (stage_peer),
      .stage_class_o  (stage_class),
      .stage_follows_o(stage_follows),
      .desc_rd_valid_o,
      .desc_rd_qid_o,
      .desc_rd_i,
      .wdb_rd_valid_o,
      .wdb_rd_wtag_o,
      .wdb_rd_data_i,
      .rsb_rd_valid_o,
      .rsb_rd_unit_o,
      .rsb_rd_data_i,
      .rsp_release_valid_o,
      .rsp_release_unit_o,
      .elem_valid_o   (elem_valid),
      .elem_ready_i   (elem_ready),
      .elem_more_o    (elem_more),
      .elem_peer_o    (elem_peer),
      .elem_class_o   (elem_class),
      .elem_first_o   (elem_first),
      .elem_slots_o   (elem_slots),
      .elem_rsv_o     (elem_rsv),
      .elem_void_o    (elem_void),
      .elem_gen_o     (elem_gen),
      .elem_data_o    (elem_data)
  );

  hsk_tx_pack #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_pack (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .sess_up_i      (sess_ok_wide),
      .restart_valid_i(restart_valid),
      .restart_peer_i (restart_peer),
      .sess_restart_valid_i,
      .sess_restart_peer_i,
      .elem_valid_i   (elem_valid),
      .elem_ready_o   (elem_ready),
      .elem_more_i    (elem_more),
      .elem_peer_i    (elem_peer),
      .elem_class_i   (elem_class),
      .elem_first_i   (elem_first),
      .elem_slots_i   (elem_slots),
      .elem_rsv_i     (elem_rsv),
      .elem_skip_i    (elem_skip),
      .elem_data_i    (elem_data),
      .stage_valid_i  (stage_valid),
      .stage_peer_i   (stage_peer),
      .stage_class_i  (stage_class),
      .stage_follows_i(stage_follows),
      .ctrl_valid_i   (ctrl_valid),
      .ctrl_peer_i    (PeerW'(ctrl_peer)),
      .ctrl_alone_i   (ctrl_alone),
      .ctrl_young_i   (ctrl_young),
      .ctrl_recent_i  (ctrl_recent),
      .ctrl_start_o   (pack_ctrl_start),
      .ctrl_pending_i (ctrl_pending),
      .due_other_i    (ctrl_due_other),
      .ctrl_late_i    (ctrl_late),
      .owed_i         (ctrl_owed),
      .age_i          (ctrl_age),
      .stall_o        (mac_stall),
      .ack_next_valid_i,
      .ack_next_peer_i,
      .link_peer_o,
      .link_state_i,
      .ack_sent_valid_o,
      .ack_sent_peer_o,
      .choice_valid_o (pack_choice),
      .choice_peer_o  (pack_choice_peer),
      .choice_later_o (pack_choice_later),
      .start_valid_o  (start_valid),
      .start_cancel_o (start_cancel),
      .start_stream_o (start_stream),
      .start_seq_i    (start_seq),
      .beat_valid_o   (beat_valid),
      .beat_first_o   (beat_first),
      .beat_last_o    (beat_last),
      .beat_long_o    (beat_long),
      .beat_data_o    (beat_data),
      .release_valid_o(release_valid),
      .release_rsp_o  (release_rsp),
      .release_lines_o(release_lines),
      .beat_slots_o   (beat_slots),
      .rp_active_i    (rp_active),
      .rp_stream_i    (rp_stream),
      .rp_valid_i     (rp_valid),
      .rp_long_i      (rp_long),
      .rp_seq_i       (rp_seq),
      .rsp_first_i    (rsp_first),
      .rp_start_o     (rp_start),
      .rp_read_o      (rp_read),
      .rp_eof_i       (rp_eof),
      .rp_slots_i     (rp_slots),
      .rp_data_i      (rp_data),
      .mac_tx_req_o,
      .mac_tx_rsp_i
  );

  hsk_tx_replay #(
      .Cfg        (Cfg),
      .MaxInflight(FetchDepth)
  ) u_replay (
      .clk_i,
      .rst_ni,
      .rsv_valid_i    (take_valid),
      .rsv_rsp_i      (take_rsp),
      .rsv_lines_i    (take_rsv),
      .release_valid_i(release_valid),
      .release_rsp_i  (release_rsp),
      .release_lines_i(release_lines),
      .avail_o        (avail),
      .inflight_i     (inflight),
      .win_ok_o       (win_ok),
      .start_valid_i  (start_valid),
      .start_cancel_i (start_cancel),
      .start_stream_i (start_stream),
      .start_seq_o    (start_seq),
      .beat_valid_i   (beat_valid),
      .beat_first_i   (beat_first),
      .beat_last_i    (beat_last),
      .ack_in_valid_i,
      .ack_in_i,
      .restart_valid_i(restart_valid),
      .restart_peer_i (restart_peer),
      .rtx_tick_i     (timer_tick),
      .backoff_tick_i (backoff_tick),
      .retry_limit_i  (cfg_i.retry_limit),
      .hold_o         (hold),
      .expired_o      (expired),
      .expiry_o       (expiry),
      .rp_active_o    (rp_active),
      .rp_stream_o    (rp_stream),
      .rp_valid_o     (rp_valid),
      .rp_seq_o       (rp_seq),
      .rp_line_o      (rp_line),
      .rp_start_i     (rp_start),
      .rp_read_i      (rp_read),
      .rp_next_i      (rp_next),
      .rp_eof_i       (rp_eof),
      .alloc_valid_o  (alloc_valid),
      .alloc_line_i   (alloc_line),
      .alloc_eof_o    (alloc_eof),
      .link_valid_o   (link_valid),
      .link_line_o    (link_line),
      .free_valid_o   (free_valid),
      .free_line_o    (free_line),
      .free_count_i   (free_count),
      .look_line_o    (look_line),
      .look_next_i    (look_next),
      .look_eof_i     (look_eof)
  );

  hsk_tx_replay_buf #(
      .Cfg(Cfg)
  ) u_replay_buf (
      .clk_i,
      .rst_ni,
      .alloc_valid_i(alloc_valid),
      .alloc_line_o (alloc_line),
      .alloc_eof_i  (alloc_eof),
      .alloc_first_i(beat_first),
      .alloc_long_i (beat_long),
      .alloc_slots_i(beat_slots),
      .alloc_data_i (beat_data),
      .link_valid_i (link_valid),
      .link_line_i  (link_line),
      .free_valid_i (free_valid),
      .free_line_i  (free_line),
      .free_count_o (free_count),
      .look_line_i  (look_line),
      .look_next_o  (look_next),
      .look_eof_o   (look_eof),
      .rd_valid_i   (rp_read),
      .rd_line_i    (rp_line),
      .rd_next_o    (rp_next),
      .rd_eof_o     (rp_eof),
      .rd_slots_o   (rp_slots),
      .rd_long_o    (rp_long),
      .rd_data_o    (rp_data)
  );

`ifndef SYNTHESIS
  a_grant_in_session :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ready_o && !take_lerr |-> grant_valid_i && sess_up_i[grant_i.peer])
  else $error("hsk_tx: grant accepted for a peer without session");
`endif

endmodule
