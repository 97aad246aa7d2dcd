// Response matching and the fabric R and B channels.
// Every tag keeps its request's AXI ID, burst shape, generation and peer from acceptance until
// its response has been handshaken at the fabric. Response headers from rx are matched on tag,
// generation and peer, held until their frame is accepted and matched again then. Per-ID lists
// return R and B in acceptance order, and R data is gathered from the read-data buffer at one
// beat a cycle. After an abandonment a sweep ends every tag sent in an old stream with SLVERR.
// Allocations, grants, local errors and abandonments are registered on the way in.
module hsk_complete
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = hsk_pkg::fab_req_t,
    parameter type fab_rsp_t = hsk_pkg::fab_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  csr_cfg_t                        cfg_i,
    // fabric R and B (only the R and B fields of fab_rsp_o are used)
    input  fab_req_t                        fab_req_i,
    output fab_rsp_t                        fab_rsp_o,
    // allocations from ingress
    input  logic                            rd_alloc_valid_i,
    input  cpl_alloc_t                      rd_alloc_i,
    input  logic                            wr_alloc_valid_i,
    input  cpl_alloc_t                      wr_alloc_i,
    // last W beat of each write or atomic
    input  logic                            wdone_valid_i,
    input  logic        [       WrTagW-1:0] wdone_wtag_i,
    // grants (deadline start)
    input  logic                            grant_fire_i,
    input  grant_t                          grant_i,
    // local errors
    input  logic                            shaper_lerr_valid_i,
    input  cpl_lerr_t                       shaper_lerr_i,
    input  logic                            tx_lerr_valid_i,
    input  cpl_lerr_t                       tx_lerr_i,
    // tags back to ingress
    output logic                            tag_free_rd_valid_o,
    output logic        [       RdTagW-1:0] tag_free_rd_tag_o,
    output logic                            tag_free_wr_valid_o,
    output logic        [       WrTagW-1:0] tag_free_wr_tag_o,
    // response elements from rx
    input  logic                            rsp_hdr_valid_i,
    input  cpl_rsp_t                        rsp_hdr_i,
    output logic                            rsp_hdr_ok_o,
    input  logic                            rsp_fend_valid_i,
    input  logic                            rsp_fend_accept_i,
    input  rdb_wr_t     [SlotsPerBlock-1:0] rdb_wr_i,
    // session restarts
    input  logic                            sess_restart_valid_i,
    input  logic        [        PeerW-1:0] sess_restart_peer_i,
    // abandoned send streams
    input  peer_event_t                     abandon_i,
    input  stream_gen_t [     MaxPeers-1:0] stream_gen_i,
    // fault log
    output logic                            fault_valid_o,
    output fault_t                          fault_o
);

  localparam int unsigned NumRd = Cfg.NumRdTags;
  localparam int unsigned NumWr = Cfg.NumWrTags;
  localparam int unsigned NumIds = 2 ** FabIdW;
  localparam int unsigned EpochCountW = 4;

  // input register
  logic rd_alloc_valid_q;
  cpl_alloc_t rd_alloc_q;
  logic wr_alloc_valid_q;
  cpl_alloc_t wr_alloc_q;
  logic grant_fire_q;
  grant_t grant_q;
  stream_gen_t grant_gen_q;
  logic shaper_lerr_valid_q;
  cpl_lerr_t shaper_lerr_q;
  logic tx_lerr_valid_q;
  cpl_lerr_t tx_lerr_q;
  logic abandon_q;

  // tag rows
  logic [NumRd-1:0] rd_await;
  logic [NumRd-1:0] rd_done;
  logic [NumRd-1:0] rd_atomic;
  logic [GenW-1:0] rd_gen[NumRd];
  logic [PeerW-1:0] rd_peer[NumRd];
  stream_gen_t rd_stream[NumRd];
  logic [NumWr-1:0] wr_await;
  logic [NumWr-1:0] wr_done;
  logic [NumWr-1:0] wr_wdone;
  logic [NumWr-1:0] wr_atomic;
  logic [GenW-1:0] wr_gen[NumWr];
  logic [PeerW-1:0] wr_peer[NumWr];
  logic [RdTagW-1:0] wr_rtag[NumWr];
  stream_gen_t wr_stream[NumWr];

  // allocation and commit
  logic atomic_alloc;
  logic commit_rd;
  logic commit_wr;
  cpl_pend_t commit;
  logic walk_accept;

  // R path
  logic rd_pick_valid;
  logic rd_pick_ready;
  logic [RdTagW-1:0] rd_pick_tag;
  logic [FabIdW-1:0] rd_pick_id;
  logic [RdTagW-1:0] shape_tag;
  cpl_shape_t shape;
  logic beat_valid;
  logic beat_ready;
  cpl_beat_t beat;
  logic r_valid;
  cpl_rbeat_t r_beat;
  logic r_fire;

  // B path
  logic wr_pick_valid;
  logic wr_pick_ready;
  logic [WrTagW-1:0] wr_pick_tag;
  logic [FabIdW-1:0] wr_pick_id;
  cpl_bresp_t b_push;
  logic b_valid;
  cpl_bresp_t b_resp;
  logic b_fire;
  logic [1:0] unused_b_count;

  // deadline
  logic deadline_on;
  logic [TimerW-1:0] epoch_cycles;
  logic [TimerW-1:0] epoch_count_q;
  logic [EpochCountW-1:0] epoch_q;
  logic [EpochCountW-1:0] grant_epoch_q;
  logic grant_is_wr;
  logic grant_wr;
  logic [WrTagW-1:0] grant_wtag;
  logic grant_rd;
  logic [RdTagW-1:0] grant_rtag;
  logic [NumRd-1:0] rd_expire;
  logic [NumWr-1:0] wr_expire;
  logic rd_late;
  logic wr_late;
  logic rd_walk;
  logic wr_walk;
  logic rd_report_valid;
  logic rd_report_ready;
  logic [PartW-1:0] rd_report_part;
  logic [PeerW-1:0] rd_report_peer;
  logic wr_report_valid;
  logic wr_report_ready;
  logic [PartW-1:0] wr_report_part;
  logic [PeerW-1:0] wr_report_peer;
  logic fault_valid_q;
  fault_t fault_q;

  // abandonment
  logic rd_abandon;
  logic [RdTagW-1:0] rd_abandon_tag;
  logic wr_abandon;
  logic [WrTagW-1:0] wr_abandon_tag;

  // -------------------------------------------------------------------------
  // Input register
  // -------------------------------------------------------------------------

  // These inputs fan out to every tag row and list, so they are registered, all in one stage to
  // keep their order. A grant keeps its peer's stream generation and the epoch of its own cycle,
  // which the sent bit and the deadline would have seen without the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_alloc_valid_q <= 1'b0;
      rd_alloc_q <= '0;
      wr_alloc_valid_q <= 1'b0;
      wr_alloc_q <= '0;
      grant_fire_q <= 1'b0;
      grant_q <= '0;
      grant_gen_q <= '0;
      grant_epoch_q <= '0;
      shaper_lerr_valid_q <= 1'b0;
      shaper_lerr_q <= '0;
      tx_lerr_valid_q <= 1'b0;
      tx_lerr_q <= '0;
      abandon_q <= 1'b0;
    end else begin
      rd_alloc_valid_q <= rd_alloc_valid_i;
      rd_alloc_q <= rd_alloc_i;
      wr_alloc_valid_q <= wr_alloc_valid_i;
      wr_alloc_q <= wr_alloc_i;
      grant_fire_q <= grant_fire_i;
      grant_q <= grant_i;
      grant_gen_q <= stream_gen_i[grant_i.peer];
      grant_epoch_q <= epoch_q;
      shaper_lerr_valid_q <= shaper_lerr_valid_i;
      shaper_lerr_q <= shaper_lerr_i;
      tx_lerr_valid_q <= tx_lerr_valid_i;
      tx_lerr_q <= tx_lerr_i;
      abandon_q <= abandon_i.valid;
    end
  end

  assign atomic_alloc = wr_alloc_valid_q && (wr_alloc_q.kind == ReqAtomic);
  assign r_fire = r_valid && fab_req_i.r_ready;
  assign b_fire = b_valid && fab_req_i.b_ready;

  // -------------------------------------------------------------------------
  // Tag tables and response match
  // -------------------------------------------------------------------------

  hsk_complete_tags #(
      .NumRd(NumRd),
      .NumWr(NumWr)
  ) u_tags (
      .clk_i,
      .rst_ni,
      .rd_alloc_valid_i   (rd_alloc_valid_q),
      .rd_alloc_i         (rd_alloc_q),
      .wr_alloc_valid_i   (wr_alloc_valid_q),
      .wr_alloc_i         (wr_alloc_q),
      .wdone_valid_i,
      .wdone_wtag_i,
      .commit_rd_i        (commit_rd),
      .commit_wr_i        (commit_wr),
      .commit_i           (commit),
      .shaper_lerr_valid_i(shaper_lerr_valid_q),
      .shaper_lerr_i      (shaper_lerr_q),
      .tx_lerr_valid_i    (tx_lerr_valid_q),
      .tx_lerr_i          (tx_lerr_q),
      .rd_expire_i        (rd_expire),
      .wr_expire_i        (wr_expire),
      .rd_abandon_valid_i (rd_abandon),
      .rd_abandon_tag_i   (rd_abandon_tag),
      .wr_abandon_valid_i (wr_abandon),
      .wr_abandon_tag_i   (wr_abandon_tag),
      .rd_finish_valid_i  (r_fire && r_beat.last),
      .rd_finish_tag_i    (r_beat.rtag),
      .wr_finish_valid_i  (b_fire),
      .wr_finish_tag_i    (b_resp.wtag),
      .rd_free_valid_i    (tag_free_rd_valid_o),
      .rd_free_tag_i      (tag_free_rd_tag_o),
      .wr_free_valid_i    (tag_free_wr_valid_o),
      .wr_free_tag_i      (tag_free_wr_tag_o),
      .rd_await_o         (rd_await),
      .rd_done_o          (rd_done),
      .rd_atomic_o        (rd_atomic),
      .rd_gen_o           (rd_gen),
      .rd_peer_o          (rd_peer),
      .rd_stream_o        (rd_stream),
      .wr_await_o         (wr_await),
      .wr_done_o          (wr_done),
      .wr_wdone_o         (wr_wdone),
      .wr_atomic_o        (wr_atomic),
      .wr_gen_o           (wr_gen),
      .wr_peer_o          (wr_peer),
      .wr_rtag_o          (wr_rtag),
      .wr_stream_o        (wr_stream),
      .shape_tag_i        (shape_tag),
      .shape_o            (shape),
      .bresp_tag_i        (wr_pick_tag),
      .bresp_o            (b_push.resp)
  );

  hsk_complete_match #(
      .NumRd(NumRd),
      .NumWr(NumWr)
  ) u_match (
      .clk_i,
      .rst_ni,
      .rsp_hdr_valid_i,
      .rsp_hdr_i,
      .rsp_hdr_ok_o,
      .rsp_fend_valid_i,
      .rsp_fend_accept_i,
      .rd_await_i   (rd_await),
      .rd_atomic_i  (rd_atomic),
      .rd_gen_i     (rd_gen),
      .rd_peer_i    (rd_peer),
      .wr_await_i   (wr_await),
      .wr_atomic_i  (wr_atomic),
      .wr_gen_i     (wr_gen),
      .wr_peer_i    (wr_peer),
      .wr_rtag_i    (wr_rtag),
      .commit_rd_o  (commit_rd),
      .commit_wr_o  (commit_wr),
      .commit_o     (commit),
      .walk_accept_o(walk_accept)
  );

  // -------------------------------------------------------------------------
  // R channel
  // -------------------------------------------------------------------------

  // A data-returning atomic takes its place among the reads of its AWID, ahead of an AR
  // accepted in the same cycle.
  hsk_complete_order #(
      .NumTags(NumRd),
      .TagW   (RdTagW),
      .NumIds (NumIds),
      .IdW    (FabIdW)
  ) u_rd_order (
      .clk_i,
      .rst_ni,
      .a_valid_i   (atomic_alloc),
      .a_id_i      (wr_alloc_q.id),
      .a_tag_i     (wr_alloc_q.rtag),
      .b_valid_i   (rd_alloc_valid_q),
      .b_id_i      (rd_alloc_q.id),
      .b_tag_i     (rd_alloc_q.rtag),
      .ready_i     (rd_done),
      .pick_valid_o(rd_pick_valid),
      .pick_ready_i(rd_pick_ready),
      .pick_tag_o  (rd_pick_tag),
      .pick_id_o   (rd_pick_id)
  );

  hsk_complete_rseq u_rseq (
      .clk_i,
      .rst_ni,
      .pick_valid_i(rd_pick_valid),
      .pick_ready_o(rd_pick_ready),
      .pick_tag_i  (rd_pick_tag),
      .pick_id_i   (rd_pick_id),
      .shape_tag_o (shape_tag),
      .shape_i     (shape),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o      (beat)
  );

  hsk_complete_rdb #(
      .NumRdTags(NumRd)
  ) u_rdb (
      .clk_i,
      .rst_ni,
      .rdb_wr_i,
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .r_valid_o   (r_valid),
      .r_ready_i   (fab_req_i.r_ready),
      .r_o         (r_beat)
  );

  // -------------------------------------------------------------------------
  // B channel
  // -------------------------------------------------------------------------

  hsk_complete_order #(
      .NumTags(NumWr),
      .TagW   (WrTagW),
      .NumIds (NumIds),
      .IdW    (FabIdW)
  ) u_wr_order (
      .clk_i,
      .rst_ni,
      .a_valid_i   (wr_alloc_valid_q),
      .a_id_i      (wr_alloc_q.id),
      .a_tag_i     (wr_alloc_q.wtag),
      .b_valid_i   (1'b0),
      .b_id_i      ('0),
      .b_tag_i     ('0),
      .ready_i     (wr_done & wr_wdone),
      .pick_valid_o(wr_pick_valid),
      .pick_ready_i(wr_pick_ready),
      .pick_tag_o  (wr_pick_tag),
      .pick_id_o   (wr_pick_id)
  );

  assign b_push.wtag = wr_pick_tag;
  assign b_push.id   = wr_pick_id;

  hsk_fifo #(
      .data_t(cpl_bresp_t),
      .Depth (2)
  ) u_b_out (
      .clk_i,
      .rst_ni,
      .push_valid_i(wr_pick_valid),
      .push_ready_o(wr_pick_ready),
      .push_data_i (b_push),
      .pop_valid_o (b_valid),
      .pop_ready_i (fab_req_i.b_ready),
      .pop_data_o  (b_resp),
      .count_o     (unused_b_count)
  );

  // -------------------------------------------------------------------------
  // Deadline and tag return
  // -------------------------------------------------------------------------

  // An epoch is an eighth of the timeout, and a timeout of zero turns the deadline off.
  assign deadline_on  = (cfg_i.e2e_timeout != '0);
  assign epoch_cycles = (cfg_i.e2e_timeout < TimerW'(16)) ? TimerW'(1) : (cfg_i.e2e_timeout >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_count_q <= '0;
      epoch_q <= '0;
    end else if (epoch_count_q + 1'b1 >= epoch_cycles) begin
      epoch_count_q <= '0;
      epoch_q <= epoch_q + 1'b1;
    end else begin
      epoch_count_q <= epoch_count_q + 1'b1;
    end
  end

  // A data-returning atomic is granted by its write tag, and its read tag runs the same deadline.
  assign grant_wtag = WrTagW'(grant_q.qid);
  assign grant_is_wr = (grant_q.qid < QidW'(MaxWrTags));
  assign grant_wr = grant_fire_q && grant_is_wr;
  assign grant_rd = grant_fire_q && (grant_is_wr ? wr_atomic[grant_wtag] : 1'b1);
  assign grant_rtag = grant_is_wr ? wr_rtag[grant_wtag] : RdTagW'(grant_q.qid - QidW'(MaxWrTags));

  assign rd_late = rsp_hdr_valid_i && ((rsp_hdr_i.kind == ElemRdRsp) || (rsp_hdr_i.kind == ElemAtRsp));
  assign wr_late = rsp_hdr_valid_i && ((rsp_hdr_i.kind == ElemWrRsp) || (rsp_hdr_i.kind == ElemAtRsp));
  assign rd_walk = walk_accept && (commit.kind != PendWrite);
  assign wr_walk = walk_accept && (commit.kind != PendRead);

  hsk_complete_deadline #(
      .NumTags(NumRd),
      .TagW   (RdTagW),
      .AgeW   (EpochCountW)
  ) u_rd_deadline (
      .clk_i,
      .rst_ni,
      .enable_i       (deadline_on),
      .epoch_i        (epoch_q),
      .arm_valid_i    (grant_rd),
      .arm_epoch_i    (grant_epoch_q),
      .arm_tag_i      (grant_rtag),
      .arm_part_i     (grant_q.part),
      .arm_peer_i     (grant_q.peer),
      .await_i        (rd_await),
      .quiet_i        (rd_atomic),
      .gen_i          (rd_gen),
      .peer_i         (rd_peer),
      .expire_o       (rd_expire),
      .late_valid_i   (rd_late),
      .late_tag_i     (rsp_hdr_i.rtag),
      .late_gen_i     (rsp_hdr_i.rgen),
      .late_peer_i    (rsp_hdr_i.peer),
      .restart_valid_i(sess_restart_valid_i),
      .restart_peer_i (sess_restart_peer_i),
      .walk_valid_i   (rd_walk),
      .walk_tag_i     (commit.rtag),
      .walk_gen_i     (commit.rgen),
      .walk_peer_i    (commit.peer),
      .finish_valid_i (r_fire && r_beat.last),
      .finish_tag_i   (r_beat.rtag),
      .free_valid_o   (tag_free_rd_valid_o),
      .free_tag_o     (tag_free_rd_tag_o),
      .report_valid_o (rd_report_valid),
      .report_ready_i (rd_report_ready),
      .report_part_o  (rd_report_part),
      .report_peer_o  (rd_report_peer)
  );

  hsk_complete_deadline #(
      .NumTags(NumWr),
      .TagW   (WrTagW),
      .AgeW   (EpochCountW)
  ) u_wr_deadline (
      .clk_i,
      .rst_ni,
      .enable_i       (deadline_on),
      .epoch_i        (epoch_q),
      .arm_valid_i    (grant_wr),
      .arm_epoch_i    (grant_epoch_q),
      .arm_tag_i      (grant_wtag),
      .arm_part_i     (grant_q.part),
      .arm_peer_i     (grant_q.peer),
      .await_i        (wr_await),
      .quiet_i        ('0),
      .gen_i          (wr_gen),
      .peer_i         (wr_peer),
      .expire_o       (wr_expire),
      .late_valid_i   (wr_late),
      .late_tag_i     (rsp_hdr_i.wtag),
      .late_gen_i     (rsp_hdr_i.wgen),
      .late_peer_i    (rsp_hdr_i.peer),
      .restart_valid_i(sess_restart_valid_i),
      .restart_peer_i (sess_restart_peer_i),
      .walk_valid_i   (wr_walk),
      .walk_tag_i     (commit.wtag),
      .walk_gen_i     (commit.wgen),
      .walk_peer_i    (commit.peer),
      .finish_valid_i (b_fire),
      .finish_tag_i   (b_resp.wtag),
      .free_valid_o   (tag_free_wr_valid_o),
      .free_tag_o     (tag_free_wr_tag_o),
      .report_valid_o (wr_report_valid),
      .report_ready_i (wr_report_ready),
      .report_part_o  (wr_report_part),
      .report_peer_o  (wr_report_peer)
  );

  // timeout faults, writes first
  assign wr_report_ready = 1'b1;
  assign rd_report_ready = !wr_report_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      fault_valid_q <= wr_report_valid || rd_report_valid;
      fault_q.code  <= FaultTimeout;
      fault_q.addr  <= '0;
      if (wr_report_valid) begin
        fault_q.part <= wr_report_part;
        fault_q.peer <= wr_report_peer;
      end else begin
        fault_q.part <= rd_report_part;
        fault_q.peer <= rd_report_peer;
      end
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  // -------------------------------------------------------------------------
  // Abandonment sweep
  // -------------------------------------------------------------------------

  hsk_complete_sweep #(
      .NumRd(NumRd),
      .NumWr(NumWr)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .rd_alloc_valid_i  (rd_alloc_valid_q),
      .rd_alloc_tag_i    (rd_alloc_q.rtag),
      .at_alloc_valid_i  (atomic_alloc),
      .at_alloc_tag_i    (wr_alloc_q.rtag),
      .wr_alloc_valid_i  (wr_alloc_valid_q),
      .wr_alloc_tag_i    (wr_alloc_q.wtag),
      .grant_rd_i        (grant_rd),
      .grant_rtag_i      (grant_rtag),
      .grant_wr_i        (grant_wr),
      .grant_wtag_i      (grant_wtag),
      .grant_is_wr_i     (grant_is_wr),
      .grant_gen_i       (grant_gen_q),
      .rd_await_i        (rd_await),
      .rd_peer_i         (rd_peer),
      .rd_stream_i       (rd_stream),
      .wr_await_i        (wr_await),
      .wr_peer_i         (wr_peer),
      .wr_stream_i       (wr_stream),
      .abandon_valid_i   (abandon_q),
      .stream_gen_i,
      .rd_abandon_valid_o(rd_abandon),
      .rd_abandon_tag_o  (rd_abandon_tag),
      .wr_abandon_valid_o(wr_abandon),
      .wr_abandon_tag_o  (wr_abandon_tag)
  );

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  always_comb begin
    fab_rsp_o = '0;
    fab_rsp_o.r_valid = r_valid;
    fab_rsp_o.r.id = r_beat.id;
    fab_rsp_o.r.data = r_beat.data;
    fab_rsp_o.r.resp = r_beat.resp;
    fab_rsp_o.r.last = r_beat.last;
    fab_rsp_o.b_valid = b_valid;
    fab_rsp_o.b.id = b_resp.id;
    fab_rsp_o.b.resp = b_resp.resp;
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, fab_req_i, grant_q, unused_b_count, abandon_i.peer};

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_rsp_o.r_valid && !fab_req_i.r_ready |=> fab_rsp_o.r_valid && $stable(
      fab_rsp_o.r
  ));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_rsp_o.b_valid && !fab_req_i.b_ready |=> fab_rsp_o.b_valid && $stable(
      fab_rsp_o.b
  ));
  a_b_after_wdone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> wr_wdone[b_resp.wtag])
  else $error("hsk_complete: B for write tag %0d before its last W beat", b_resp.wtag);
  a_grant_awaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!grant_wr || wr_await[grant_wtag]) && (!grant_rd || rd_await[grant_rtag]))
  else $error("hsk_complete: grant of qid %0d that awaits nothing", grant_q.qid);
  // Nothing may name a tag while its allocation is still in the input register.
  a_grant_after_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_wr && wr_alloc_valid_q && wr_alloc_q.wtag == grant_wtag)
      && !(grant_rd && rd_alloc_valid_q && rd_alloc_q.rtag == grant_rtag)
      && !(grant_rd && atomic_alloc && wr_alloc_q.rtag == grant_rtag))
  else $error("hsk_complete: grant of qid %0d before its allocation", grant_q.qid);
  a_lerr_after_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(shaper_lerr_valid_q && wr_alloc_valid_q && shaper_lerr_q.qid == QidW'(wr_alloc_q.wtag))
      && !(tx_lerr_valid_q && wr_alloc_valid_q && tx_lerr_q.qid == QidW'(wr_alloc_q.wtag))
      && !(shaper_lerr_valid_q && rd_alloc_valid_q
      && shaper_lerr_q.qid == QidW'(MaxWrTags) + QidW'(rd_alloc_q.rtag))
      && !(tx_lerr_valid_q && rd_alloc_valid_q
      && tx_lerr_q.qid == QidW'(MaxWrTags) + QidW'(rd_alloc_q.rtag)));
  a_free_after_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tag_free_rd_valid_o && rd_alloc_valid_q && rd_alloc_q.rtag == tag_free_rd_tag_o)
      && !(tag_free_rd_valid_o && atomic_alloc && wr_alloc_q.rtag == tag_free_rd_tag_o)
      && !(tag_free_wr_valid_o && wr_alloc_valid_q && wr_alloc_q.wtag == tag_free_wr_tag_o));
  a_fault_timeout_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_valid_o |-> fault_o.code == FaultTimeout);
`endif

endmodule
