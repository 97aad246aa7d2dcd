// Response matching and the fabric R and B channels.
// Every tag keeps its request's AXI ID, burst shape, generation and peer from acceptance until
// its response has been handshaken at the fabric. Response headers from rx are matched on tag,
// generation and peer, held until their frame is accepted and matched again then. Per-ID lists
// return R and B in acceptance order, and R data is gathered from the read-data buffer at one
// beat a cycle. After an abandonment a sweep ends every tag sent in an old stream with SLVERR.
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

  // read tags
  logic [NumRd-1:0] rd_live_q;
  logic [NumRd-1:0] rd_await_q;
  logic [NumRd-1:0] rd_done_q;
  logic [NumRd-1:0] rd_data_q;
  logic [NumRd-1:0] rd_atomic_q;
  logic [GenW-1:0] rd_gen_q[NumRd];
  logic [PeerW-1:0] rd_peer_q[NumRd];
  logic [1:0] rd_resp_q[NumRd];
  logic [SlotIdxW-1:0] rd_rot_q[NumRd];
  logic [7:0] rd_len_q[NumRd];
  logic [2:0] rd_size_q[NumRd];
  logic [1:0] rd_burst_q[NumRd];
  logic [ByteIdxW-1:0] rd_addr_q[NumRd];
  logic [NumRd-1:0] rd_sent_q;
  stream_gen_t rd_stream_q[NumRd];

  // write tags
  logic [NumWr-1:0] wr_live_q;
  logic [NumWr-1:0] wr_await_q;
  logic [NumWr-1:0] wr_done_q;
  logic [NumWr-1:0] wr_wdone_q;
  logic [NumWr-1:0] wr_atomic_q;
  logic [GenW-1:0] wr_gen_q[NumWr];
  logic [PeerW-1:0] wr_peer_q[NumWr];
  logic [1:0] wr_resp_q[NumWr];
  logic [RdTagW-1:0] wr_rtag_q[NumWr];
  logic [NumWr-1:0] wr_sent_q;
  stream_gen_t wr_stream_q[NumWr];

  // allocation
  logic atomic_alloc;

  // header match and commit
  cpl_tag_view_t hdr_view;
  cpl_tag_view_t walk_view;
  logic hdr_match;
  logic hdr_ok_q;
  cpl_pend_t hdr_q;
  logic walk_valid;
  logic walk_accept;
  cpl_pend_t walk;
  logic commit_match;
  logic commit_rd;
  logic commit_wr;

  // local errors
  logic shaper_lerr_wr;
  logic shaper_lerr_rd;
  logic [WrTagW-1:0] shaper_lerr_wtag;
  logic [RdTagW-1:0] shaper_lerr_rtag;
  logic tx_lerr_wr;
  logic tx_lerr_rd;
  logic [WrTagW-1:0] tx_lerr_wtag;
  logic [RdTagW-1:0] tx_lerr_rtag;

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
  logic grant_is_wr;
  logic grant_wr;
  logic [WrTagW-1:0] grant_wtag;
  logic grant_rd;
  logic [RdTagW-1:0] grant_rtag;
  logic [NumRd-1:0] rd_expire;
  logic [NumWr-1:0] wr_expire;
  logic rd_late;
  logic wr_late;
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

  // abandonment sweep
  logic grant_in_stream;
  logic [RdTagW:0] sweep_left_q;
  logic [RdTagW-1:0] sweep_tag_q;
  logic [WrTagW-1:0] sweep_wtag;
  logic rd_abandon;
  logic wr_abandon;
  logic rd_abandon_q;
  logic wr_abandon_q;
  logic [RdTagW-1:0] rd_abandon_tag_q;
  logic [WrTagW-1:0] wr_abandon_tag_q;

  // -------------------------------------------------------------------------
  // Response match
  // -------------------------------------------------------------------------

  // An atomic recorded without a read tag (AtomicStore) is answered by its B alone.
  function automatic logic rsp_matches(input elem_kind_e kind, input logic [GenW-1:0] wgen,
                                       input logic [RdTagW-1:0] rtag, input logic [GenW-1:0] rgen,
                                       input logic [PeerW-1:0] peer, input cpl_tag_view_t view);
    logic write_ok;
    logic read_ok;
    write_ok = view.wr_valid && view.wr_await && (view.wr_gen == wgen) && (view.wr_peer == peer);
    read_ok = view.rd_valid && view.rd_await && (view.rd_atomic == (kind == ElemAtRsp))
        && (view.rd_gen == rgen) && (view.rd_peer == peer);
    case (kind)
      ElemRdRsp: return read_ok;
      ElemWrRsp: return write_ok && !view.wr_atomic;
      ElemAtRsp: return write_ok && (!view.wr_atomic || ((view.wr_rtag == rtag) && read_ok));
      default:   return 1'b0;
    endcase
  endfunction

  function automatic cpl_pend_kind_e pend_kind(input elem_kind_e kind);
    case (kind)
      ElemRdRsp: return PendRead;
      ElemWrRsp: return PendWrite;
      default:   return PendAtomic;
    endcase
  endfunction

  function automatic elem_kind_e elem_kind(input cpl_pend_kind_e kind);
    case (kind)
      PendRead:  return ElemRdRsp;
      PendWrite: return ElemWrRsp;
      default:   return ElemAtRsp;
    endcase
  endfunction

  // table lookups for the arriving header and the walked one
  always_comb begin
    hdr_view = '0;
    hdr_view.rd_valid = int'(rsp_hdr_i.rtag) < NumRd;
    hdr_view.wr_valid = int'(rsp_hdr_i.wtag) < NumWr;
    if (hdr_view.rd_valid) begin
      hdr_view.rd_await = rd_await_q[rsp_hdr_i.rtag];
      hdr_view.rd_atomic = rd_atomic_q[rsp_hdr_i.rtag];
      hdr_view.rd_gen = rd_gen_q[rsp_hdr_i.rtag];
      hdr_view.rd_peer = rd_peer_q[rsp_hdr_i.rtag];
    end
    if (hdr_view.wr_valid) begin
      hdr_view.wr_await = wr_await_q[rsp_hdr_i.wtag];
      hdr_view.wr_atomic = wr_atomic_q[rsp_hdr_i.wtag];
      hdr_view.wr_gen = wr_gen_q[rsp_hdr_i.wtag];
      hdr_view.wr_peer = wr_peer_q[rsp_hdr_i.wtag];
      hdr_view.wr_rtag = wr_rtag_q[rsp_hdr_i.wtag];
    end

    walk_view = '0;
    walk_view.rd_valid = int'(walk.rtag) < NumRd;
    walk_view.wr_valid = int'(walk.wtag) < NumWr;
    if (walk_view.rd_valid) begin
      walk_view.rd_await = rd_await_q[walk.rtag];
      walk_view.rd_atomic = rd_atomic_q[walk.rtag];
      walk_view.rd_gen = rd_gen_q[walk.rtag];
      walk_view.rd_peer = rd_peer_q[walk.rtag];
    end
    if (walk_view.wr_valid) begin
      walk_view.wr_await = wr_await_q[walk.wtag];
      walk_view.wr_atomic = wr_atomic_q[walk.wtag];
      walk_view.wr_gen = wr_gen_q[walk.wtag];
      walk_view.wr_peer = wr_peer_q[walk.wtag];
      walk_view.wr_rtag = wr_rtag_q[walk.wtag];
    end
  end

  assign hdr_match = rsp_hdr_valid_i && rsp_matches(
      rsp_hdr_i.kind, rsp_hdr_i.wgen, rsp_hdr_i.rtag, rsp_hdr_i.rgen, rsp_hdr_i.peer, hdr_view
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_ok_q <= 1'b0;
      hdr_q <= '0;
    end else begin
      hdr_ok_q <= hdr_match;
      if (rsp_hdr_valid_i) begin
        hdr_q.kind <= pend_kind(rsp_hdr_i.kind);
        hdr_q.peer <= rsp_hdr_i.peer;
        hdr_q.wtag <= rsp_hdr_i.wtag;
        hdr_q.wgen <= rsp_hdr_i.wgen;
        hdr_q.rtag <= rsp_hdr_i.rtag;
        hdr_q.rgen <= rsp_hdr_i.rgen;
        hdr_q.status <= rsp_hdr_i.status;
        hdr_q.rot <= rsp_hdr_i.rot;
      end
    end
  end

  assign rsp_hdr_ok_o = hdr_ok_q;

  hsk_complete_pending u_pending (
      .clk_i,
      .rst_ni,
      .push_valid_i (hdr_ok_q),
      .push_i       (hdr_q),
      .fend_valid_i (rsp_fend_valid_i),
      .fend_accept_i(rsp_fend_accept_i),
      .walk_valid_o (walk_valid),
      .walk_accept_o(walk_accept),
      .walk_o       (walk)
  );

  // The tag may have been answered or freed since its header was checked, so match again.
  assign commit_match = walk_valid && walk_accept && rsp_matches(
      elem_kind(walk.kind), walk.wgen, walk.rtag, walk.rgen, walk.peer, walk_view
  );
  assign commit_wr = commit_match && (walk.kind != PendRead);
  assign commit_rd = commit_match && ((walk.kind == PendRead) || walk_view.wr_atomic);

  // -------------------------------------------------------------------------
  // Local errors
  // -------------------------------------------------------------------------

  assign shaper_lerr_wtag = WrTagW'(shaper_lerr_i.qid);
  assign shaper_lerr_wr = shaper_lerr_valid_i && (shaper_lerr_i.qid < QidW'(MaxWrTags));
  assign shaper_lerr_rd = shaper_lerr_valid_i && (shaper_lerr_wr ? wr_atomic_q[shaper_lerr_wtag] : 1'b1);
  assign shaper_lerr_rtag = shaper_lerr_wr ? wr_rtag_q[shaper_lerr_wtag] :
      RdTagW'(shaper_lerr_i.qid - QidW'(MaxWrTags));

  assign tx_lerr_wtag = WrTagW'(tx_lerr_i.qid);
  assign tx_lerr_wr = tx_lerr_valid_i && (tx_lerr_i.qid < QidW'(MaxWrTags));
  assign tx_lerr_rd = tx_lerr_valid_i && (tx_lerr_wr ? wr_atomic_q[tx_lerr_wtag] : 1'b1);
  assign tx_lerr_rtag = tx_lerr_wr ? wr_rtag_q[tx_lerr_wtag] :
      RdTagW'(tx_lerr_i.qid - QidW'(MaxWrTags));

  // -------------------------------------------------------------------------
  // Tag tables
  // -------------------------------------------------------------------------

  assign atomic_alloc = wr_alloc_valid_i && (wr_alloc_i.kind == ReqAtomic);
  assign r_fire = r_valid && fab_req_i.r_ready;
  assign b_fire = b_valid && fab_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q   <= '0;
      rd_await_q  <= '0;
      rd_done_q   <= '0;
      rd_data_q   <= '0;
      rd_atomic_q <= '0;
      for (int unsigned t = 0; t < NumRd; t++) begin
        rd_stream_q[t] <= '0;
        rd_gen_q[t] <= '0;
        rd_peer_q[t] <= '0;
        rd_resp_q[t] <= RespOkay;
        rd_rot_q[t] <= '0;
        rd_len_q[t] <= '0;
        rd_size_q[t] <= '0;
        rd_burst_q[t] <= BurstIncr;
        rd_addr_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumRd; t++) begin
        if (r_fire && r_beat.last && (r_beat.rtag == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b0;
          rd_data_q[t]  <= 1'b0;
        end
        if (tag_free_rd_valid_o && (tag_free_rd_tag_o == RdTagW'(t))) rd_live_q[t] <= 1'b0;

        // allocation
        if (rd_alloc_valid_i && (rd_alloc_i.rtag == RdTagW'(t))) begin
          rd_live_q[t] <= 1'b1;
          rd_await_q[t] <= (rd_alloc_i.status == RespOkay);
          rd_done_q[t] <= (rd_alloc_i.status != RespOkay);
          rd_data_q[t] <= 1'b0;
          rd_atomic_q[t] <= 1'b0;
          rd_gen_q[t] <= rd_alloc_i.rgen;
          rd_peer_q[t] <= rd_alloc_i.peer;
          rd_resp_q[t] <= rd_alloc_i.status;
          rd_len_q[t] <= rd_alloc_i.len;
          rd_size_q[t] <= rd_alloc_i.size;
          rd_burst_q[t] <= rd_alloc_i.burst;
          rd_addr_q[t] <= rd_alloc_i.addr_lo;
          rd_stream_q[t] <= rd_alloc_i.stream_gen;
        end
        if (atomic_alloc && (wr_alloc_i.rtag == RdTagW'(t))) begin
          rd_live_q[t] <= 1'b1;
          rd_await_q[t] <= (wr_alloc_i.status == RespOkay);
          rd_done_q[t] <= (wr_alloc_i.status != RespOkay);
          rd_data_q[t] <= 1'b0;
          rd_atomic_q[t] <= 1'b1;
          rd_gen_q[t] <= wr_alloc_i.rgen;
          rd_peer_q[t] <= wr_alloc_i.peer;
          rd_resp_q[t] <= wr_alloc_i.status;
          rd_len_q[t] <= wr_alloc_i.len;
          rd_size_q[t] <= wr_alloc_i.size;
          rd_burst_q[t] <= wr_alloc_i.burst;
          rd_addr_q[t] <= wr_alloc_i.addr_lo;
          rd_stream_q[t] <= wr_alloc_i.stream_gen;
        end

        // response
        if (commit_rd && (walk.rtag == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_data_q[t]  <= (walk.status == RespOkay);
          rd_resp_q[t]  <= walk.status;
          rd_rot_q[t]   <= walk.rot;
        end
        if (shaper_lerr_rd && rd_await_q[t] && (shaper_lerr_rtag == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_resp_q[t]  <= shaper_lerr_i.status;
        end
        if (tx_lerr_rd && rd_await_q[t] && (tx_lerr_rtag == RdTagW'(t))) begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_resp_q[t]  <= tx_lerr_i.status;
        end
        if (rd_expire[t] || (rd_abandon_q && rd_await_q[t] && (rd_abandon_tag_q == RdTagW'(t))))
        begin
          rd_await_q[t] <= 1'b0;
          rd_done_q[t]  <= 1'b1;
          rd_data_q[t]  <= 1'b0;
          rd_resp_q[t]  <= RespSlvErr;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_live_q   <= '0;
      wr_await_q  <= '0;
      wr_done_q   <= '0;
      wr_wdone_q  <= '0;
      wr_atomic_q <= '0;
      for (int unsigned t = 0; t < NumWr; t++) begin
        wr_stream_q[t] <= '0;
        wr_gen_q[t] <= '0;
        wr_peer_q[t] <= '0;
        wr_resp_q[t] <= RespOkay;
        wr_rtag_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumWr; t++) begin
        if (b_fire && (b_resp.wtag == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b0;
          wr_wdone_q[t] <= 1'b0;
        end
        if (tag_free_wr_valid_o && (tag_free_wr_tag_o == WrTagW'(t))) wr_live_q[t] <= 1'b0;

        // The W side may finish before the allocation record arrives, so wdone is kept apart.
        if (wdone_valid_i && (wdone_wtag_i == WrTagW'(t))) wr_wdone_q[t] <= 1'b1;

        // allocation
        if (wr_alloc_valid_i && (wr_alloc_i.wtag == WrTagW'(t))) begin
          wr_live_q[t] <= 1'b1;
          wr_await_q[t] <= (wr_alloc_i.status == RespOkay);
          wr_done_q[t] <= (wr_alloc_i.status != RespOkay);
          wr_atomic_q[t] <= (wr_alloc_i.kind == ReqAtomic);
          wr_gen_q[t] <= wr_alloc_i.wgen;
          wr_peer_q[t] <= wr_alloc_i.peer;
          wr_resp_q[t] <= wr_alloc_i.status;
          wr_rtag_q[t] <= wr_alloc_i.rtag;
          wr_stream_q[t] <= wr_alloc_i.stream_gen;
        end

        // response
        if (commit_wr && (walk.wtag == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= walk.status;
        end
        if (shaper_lerr_wr && wr_await_q[t] && (shaper_lerr_wtag == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= shaper_lerr_i.status;
        end
        if (tx_lerr_wr && wr_await_q[t] && (tx_lerr_wtag == WrTagW'(t))) begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= tx_lerr_i.status;
        end
        if (wr_expire[t] || (wr_abandon_q && wr_await_q[t] && (wr_abandon_tag_q == WrTagW'(t))))
        begin
          wr_await_q[t] <= 1'b0;
          wr_done_q[t]  <= 1'b1;
          wr_resp_q[t]  <= RespSlvErr;
        end
      end
    end
  end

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
      .a_id_i      (wr_alloc_i.id),
      .a_tag_i     (wr_alloc_i.rtag),
      .b_valid_i   (rd_alloc_valid_i),
      .b_id_i      (rd_alloc_i.id),
      .b_tag_i     (rd_alloc_i.rtag),
      .ready_i     (rd_done_q),
      .pick_valid_o(rd_pick_valid),
      .pick_ready_i(rd_pick_ready),
      .pick_tag_o  (rd_pick_tag),
      .pick_id_o   (rd_pick_id)
  );

  always_comb begin
    shape.len = rd_len_q[shape_tag];
    shape.size = rd_size_q[shape_tag];
    shape.burst = rd_burst_q[shape_tag];
    shape.addr_lo = rd_addr_q[shape_tag];
    shape.resp = rd_resp_q[shape_tag];
    shape.data_ok = rd_data_q[shape_tag];
    shape.rot = rd_rot_q[shape_tag];
  end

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
      .a_valid_i   (wr_alloc_valid_i),
      .a_id_i      (wr_alloc_i.id),
      .a_tag_i     (wr_alloc_i.wtag),
      .b_valid_i   (1'b0),
      .b_id_i      ('0),
      .b_tag_i     ('0),
      .ready_i     (wr_done_q & wr_wdone_q),
      .pick_valid_o(wr_pick_valid),
      .pick_ready_i(wr_pick_ready),
      .pick_tag_o  (wr_pick_tag),
      .pick_id_o   (wr_pick_id)
  );

  assign b_push.wtag = wr_pick_tag;
  assign b_push.id   = wr_pick_id;
  assign b_push.resp = wr_resp_q[wr_pick_tag];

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
  // The handshake comes late from tx, so it only enables what the grant's fields select.
  assign grant_wtag = WrTagW'(grant_i.qid);
  assign grant_is_wr = (grant_i.qid < QidW'(MaxWrTags));
  assign grant_wr = grant_fire_i && grant_is_wr;
  assign grant_rd = grant_fire_i && (grant_is_wr ? wr_atomic_q[grant_wtag] : 1'b1);
  assign grant_rtag = grant_is_wr ? wr_rtag_q[grant_wtag] : RdTagW'(grant_i.qid - QidW'(MaxWrTags));

  assign rd_late = rsp_hdr_valid_i && ((rsp_hdr_i.kind == ElemRdRsp) || (rsp_hdr_i.kind == ElemAtRsp));
  assign wr_late = rsp_hdr_valid_i && ((rsp_hdr_i.kind == ElemWrRsp) || (rsp_hdr_i.kind == ElemAtRsp));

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
      .arm_tag_i      (grant_rtag),
      .arm_part_i     (grant_i.part),
      .await_i        (rd_await_q),
      .quiet_i        (rd_atomic_q),
      .gen_i          (rd_gen_q),
      .peer_i         (rd_peer_q),
      .expire_o       (rd_expire),
      .late_valid_i   (rd_late),
      .late_tag_i     (rsp_hdr_i.rtag),
      .late_gen_i     (rsp_hdr_i.rgen),
      .late_peer_i    (rsp_hdr_i.peer),
      .restart_valid_i(sess_restart_valid_i),
      .restart_peer_i (sess_restart_peer_i),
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
      .arm_tag_i      (grant_wtag),
      .arm_part_i     (grant_i.part),
      .await_i        (wr_await_q),
      .quiet_i        ('0),
      .gen_i          (wr_gen_q),
      .peer_i         (wr_peer_q),
      .expire_o       (wr_expire),
      .late_valid_i   (wr_late),
      .late_tag_i     (rsp_hdr_i.wtag),
      .late_gen_i     (rsp_hdr_i.wgen),
      .late_peer_i    (rsp_hdr_i.peer),
      .restart_valid_i(sess_restart_valid_i),
      .restart_peer_i (sess_restart_peer_i),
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

  // A tag counts as sent when tx took its grant in the stream it was stamped for. One granted
  // from an old stream is ended by tx itself, so the sweep leaves it alone.
  assign grant_in_stream = grant_is_wr ? (wr_stream_q[grant_wtag] == stream_gen_i[grant_i.peer]) :
      (rd_stream_q[grant_rtag] == stream_gen_i[grant_i.peer]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sent_q <= '0;
      wr_sent_q <= '0;
    end else begin
      if (rd_alloc_valid_i) rd_sent_q[rd_alloc_i.rtag] <= 1'b0;
      if (atomic_alloc) rd_sent_q[wr_alloc_i.rtag] <= 1'b0;
      if (wr_alloc_valid_i) wr_sent_q[wr_alloc_i.wtag] <= 1'b0;
      if (grant_rd) rd_sent_q[grant_rtag] <= grant_in_stream;
      if (grant_wr) wr_sent_q[grant_wtag] <= grant_in_stream;
    end
  end

  // Every abandonment starts a full pass over the read tags, one read and one write tag a cycle,
  // from wherever the sweep stands. A pass takes 256 cycles.
  assign sweep_wtag = WrTagW'(sweep_tag_q);
  assign rd_abandon = (sweep_left_q != '0) && rd_await_q[sweep_tag_q] && rd_sent_q[sweep_tag_q] &&
      (rd_stream_q[sweep_tag_q] != stream_gen_i[rd_peer_q[sweep_tag_q]]);
  assign wr_abandon = (sweep_left_q != '0) && wr_await_q[sweep_wtag] && wr_sent_q[sweep_wtag] &&
      (wr_stream_q[sweep_wtag] != stream_gen_i[wr_peer_q[sweep_wtag]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_left_q <= '0;
      sweep_tag_q <= '0;
      rd_abandon_q <= 1'b0;
      wr_abandon_q <= 1'b0;
      rd_abandon_tag_q <= '0;
      wr_abandon_tag_q <= '0;
    end else begin
      if (abandon_i.valid) sweep_left_q <= (RdTagW + 1)'(NumRd);
      else if (sweep_left_q != '0) sweep_left_q <= sweep_left_q - 1'b1;
      if (sweep_left_q != '0)
        sweep_tag_q <= (sweep_tag_q == RdTagW'(NumRd - 1)) ? '0 : sweep_tag_q + 1'b1;

      rd_abandon_q <= rd_abandon;
      wr_abandon_q <= wr_abandon;
      rd_abandon_tag_q <= sweep_tag_q;
      wr_abandon_tag_q <= sweep_wtag;
    end
  end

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
  assign unused_inputs = ^{cfg_i, fab_req_i, grant_i, rd_alloc_i.wtag, rd_alloc_i.wgen,
                           rd_alloc_i.kind, unused_b_count, abandon_i.peer};

  // the sweep covers the write tags with the low bits of the read tag count
  if (NumWr > NumRd) begin : gen_sweep_check
    $error("hsk_complete: the abandonment sweep needs no more write tags than read tags");
  end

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
  a_rd_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_alloc_valid_i |-> int'(rd_alloc_i.rtag) < NumRd && !rd_live_q[rd_alloc_i.rtag])
  else $error("hsk_complete: read tag %0d allocated while live", rd_alloc_i.rtag);
  a_at_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_alloc |-> int'(wr_alloc_i.rtag) < NumRd && !rd_live_q[wr_alloc_i.rtag]
      && !(rd_alloc_valid_i && rd_alloc_i.rtag == wr_alloc_i.rtag))
  else $error("hsk_complete: atomic read tag %0d allocated while live", wr_alloc_i.rtag);
  a_wr_alloc_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_alloc_valid_i |-> int'(wr_alloc_i.wtag) < NumWr && !wr_live_q[wr_alloc_i.wtag])
  else $error("hsk_complete: write tag %0d allocated while live", wr_alloc_i.wtag);
  a_rd_finish_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && r_beat.last |-> rd_live_q[r_beat.rtag] && rd_done_q[r_beat.rtag])
  else $error("hsk_complete: last R beat of read tag %0d that is not done", r_beat.rtag);
  a_wr_finish_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> wr_live_q[b_resp.wtag] && wr_done_q[b_resp.wtag])
  else $error("hsk_complete: B of write tag %0d that is not done", b_resp.wtag);
  a_b_after_wdone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> wr_wdone_q[b_resp.wtag])
  else $error("hsk_complete: B for write tag %0d before its last W beat", b_resp.wtag);
  a_wdone_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdone_valid_i |-> int'(wdone_wtag_i) < NumWr && !wr_wdone_q[wdone_wtag_i])
  else $error("hsk_complete: second wdone for write tag %0d", wdone_wtag_i);
  a_shaper_lerr_awaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shaper_lerr_valid_i |-> (shaper_lerr_wr ? wr_await_q[shaper_lerr_wtag] :
      rd_await_q[shaper_lerr_rtag]))
  else $error("hsk_complete: local error for qid %0d that awaits nothing", shaper_lerr_i.qid);
  a_tx_lerr_awaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_lerr_valid_i |-> (tx_lerr_wr ? wr_await_q[tx_lerr_wtag] : rd_await_q[tx_lerr_rtag]))
  else $error("hsk_complete: local error for qid %0d that awaits nothing", tx_lerr_i.qid);
  a_await_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rd_await_q | rd_done_q) & ~rd_live_q) == '0 && ((wr_await_q | wr_done_q) & ~wr_live_q) == '0);
  a_grant_awaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!grant_wr || wr_await_q[grant_wtag]) && (!grant_rd || rd_await_q[grant_rtag]))
  else $error("hsk_complete: grant of qid %0d that awaits nothing", grant_i.qid);
  a_fault_timeout_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_valid_o |-> fault_o.code == FaultTimeout);
  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tag_free_rd_valid_o || (rd_live_q[tag_free_rd_tag_o] && !rd_await_q[tag_free_rd_tag_o]))
      && (!tag_free_wr_valid_o || (wr_live_q[tag_free_wr_tag_o] && !wr_await_q[tag_free_wr_tag_o])))
  else $error("hsk_complete: free of a tag that is not allocated or still awaits");
`endif

endmodule
