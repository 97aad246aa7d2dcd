// Frame stage: takes the parser's items of one beat a cycle and decides everything that depends on
// the link state. At slot 0 it checks the sessions and the stream and numbers a taken request frame,
// for every request element of the beat it reserves target resources, and at the last beat it
// decides the frame, updates the stream and hands the decision to the target a cycle later.
module hsk_rx_frame
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  csr_cfg_t                                                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // items of one beat from the parser
    input  logic         [SlotsPerBeat-1:0]                               item_valid_i,
    input  rx_item_t     [SlotsPerBeat-1:0]                               item_i,
    input  logic                                                          hdr_crc_bad_i,
    // request elements of the beat in this stage, for the lanes
    output logic         [SlotsPerBeat-1:0]                               req_elem_o,
    output logic         [SlotsPerBeat-1:0]                               reserve_o,
    output rx_elem_t     [SlotsPerBeat-1:0]                               elem_o,
    output logic         [       PeerW-1:0]                               elem_src_o,
    output logic         [       FnumW-1:0]                               elem_fnum_o,
    output logic                                                          fnum_alloc_o,
    input  logic         [    NumFnums-1:0]                               fnum_open_i,
    input  logic                                                          rd_push_i,
    input  line_mask_t                                                    rd_push_lines_i,
    input  logic                                                          wr_push_i,
    input  logic                                                          wr_push_atomic_i,
    input  line_mask_t                                                    wr_push_lines_i,
    // frame decision, a cycle later
    output logic                                                          fdec_valid_o,
    output tgt_fend_t                                                     fdec_o,
    input  tgt_rsv_t                                                      rsv_i,
    input  tgt_claim_t                                                    claim_i,
    output tgt_refusal_t                                                  refusal_o,
    // lines of writes that are not pushed, a cycle later
    output logic         [             1:0][          1:0]                land_free_valid_o,
    output logic         [             1:0][          1:0][LandLineW-1:0] land_free_line_o,
    // response lane
    output logic         [SlotsPerBeat-1:0]                               rsp_push_o,
    output rx_rsp_item_t [SlotsPerBeat-1:0]                               rsp_item_o,
    output logic         [    MaxPeers-1:0][ResetGenW-1:0]                reset_gen_o,
    // link state to tx
    input  logic         [       PeerW-1:0]                               link_peer_i,
    output link_state_t                                                   link_state_o,
    output logic         [    MaxPeers-1:0]                               ack_pending_o,
    output logic                                                          ack_next_valid_o,
    output logic         [       PeerW-1:0]                               ack_next_peer_o,
    output logic         [    MaxPeers-1:0]                               sess_up_o,
    input  logic                                                          ack_sent_valid_i,
    input  logic         [       PeerW-1:0]                               ack_sent_peer_i,
    output logic                                                          ack_in_valid_o,
    output ack_in_t                                                       ack_in_o,
    output logic                                                          sess_answer_valid_o,
    output logic         [       PeerW-1:0]                               sess_answer_peer_o,
    output logic                                                          sess_restart_valid_o,
    output logic         [       PeerW-1:0]                               sess_restart_peer_o,
    input  logic                                                          peer_down_valid_i,
    input  logic         [       PeerW-1:0]                               peer_down_peer_i,
    // counter events
    output rx_count_t                                                     count_o
);

  localparam int unsigned NumPeers = Cfg.NumPeers;
  localparam int unsigned SeqW = Cfg.SeqW;
  localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1;
  // -------------------------------------------------------------------------
  // Stage register
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0] valid_q;
  rx_item_t [SlotsPerBeat-1:0] item_q;
  logic hdr_crc_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      hdr_crc_bad_q <= 1'b0;
    end else begin
      valid_q <= item_valid_i;
      hdr_crc_bad_q <= hdr_crc_bad_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i != '0) item_q <= item_i;
  end

  // beat summary
  // verilator lint_off UNUSEDSIGNAL
  // slot 0 and the headers each use only some of the fields
  rx_start_t start;
  rx_elem_t [SlotsPerBeat-1:0] elem;
  // verilator lint_on UNUSEDSIGNAL
  logic is_start;
  logic is_end;
  logic req_frame;
  logic rsp_frame;
  rx_fin_t fin;
  logic [SlotsPerBeat-1:0] is_elem;
  logic [SlotsPerBeat-1:0] is_req;
  logic [SlotsPerBeat-1:0] crc_bad;

  assign start = item_start(item_q[0]);
  assign is_start = valid_q[0] && item_q[0].is_start;

  always_comb begin
    is_end = 1'b0;
    req_frame = 1'b0;
    rsp_frame = 1'b0;
    fin = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      elem[j] = item_elem(item_q[j]);
      is_elem[j] = valid_q[j] && item_q[j].is_elem;
      is_req[j] = is_elem[j] && item_q[j].req_frame;
      crc_bad[j] = is_elem[j] && !item_q[j].crc_ok;
      if (valid_q[j]) begin
        is_end = is_end || item_q[j].is_end;
        req_frame = req_frame || item_q[j].req_frame;
        rsp_frame = rsp_frame || item_q[j].rsp_frame;
        fin = fin | item_q[j].fin;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Slot 0: sessions and stream check
  // -------------------------------------------------------------------------

  logic sess_stale;
  logic sess_record;
  logic sess_first;
  logic sess_echo_ok;
  logic [PeerIdxW-1:0] start_src;
  sess_t link_own_sess;
  sess_t link_peer_sess;
  logic link_peer_sess_valid;
  logic [NumPeers-1:0] sess_up;

  assign start_src = PeerIdxW'(start.src);

  hsk_rx_session #(
      .NumPeers(NumPeers)
  ) u_session (
      .clk_i,
      .rst_ni,
      .incarnation_i(cfg_i.incarnation),
      .check_valid_i(is_start),
      .check_peer_i(start_src),
      .check_src_sess_i(start.src_sess),
      .check_echo_valid_i(start.echo_valid),
      .check_echo_sess_i(start.echo_sess),
      .check_stale_o(sess_stale),
      .check_record_o(sess_record),
      .check_first_o(sess_first),
      .check_echo_ok_o(sess_echo_ok),
      .down_valid_i(peer_down_valid_i),
      .down_peer_i(PeerIdxW'(peer_down_peer_i)),
      .link_peer_i(PeerIdxW'(link_peer_i)),
      .link_own_sess_o(link_own_sess),
      .link_peer_sess_o(link_peer_sess),
      .link_peer_sess_valid_o(link_peer_sess_valid),
      .up_o(sess_up)
  );

  logic start_live;
  logic start_current;
  logic stream_reset_sess;
  logic [NumPeers-1:0] stream_reset;

  assign start_live = is_start && !sess_stale;
  assign start_current = start_live && sess_echo_ok;
  assign stream_reset_sess = start_live && sess_record;

  always_comb begin
    stream_reset = '0;
    if (stream_reset_sess) stream_reset[start_src] = 1'b1;
    if (peer_down_valid_i) stream_reset[PeerIdxW'(peer_down_peer_i)] = 1'b1;
  end

  // streams
  logic check_take;
  logic check_newer;
  logic [1:0] end_valid;
  logic [1:0][PeerIdxW-1:0] end_peer;
  logic [1:0][SeqW-1:0] end_seq;
  logic [1:0] end_intact;
  logic [1:0] end_refused;
  logic [1:0] end_overrun;
  ack_kind_e ack_req_kind;
  logic [SeqW-1:0] ack_req_seq;
  ack_kind_e ack_rsp_kind;
  logic [SeqW-1:0] ack_rsp_seq;
  logic [NumPeers-1:0] pending;
  logic sent_nak;
  logic sent_busy;

  hsk_rx_stream #(
      .NumPeers(NumPeers),
      .SeqW(SeqW)
  ) u_stream (
      .clk_i,
      .rst_ni,
      .check_peer_i(start_src),
      .check_rsp_i(item_q[0].rsp_frame),
      .check_seq_i(SeqW'(start.seq)),
      .check_take_o(check_take),
      .check_newer_o(check_newer),
      .end_valid_i(end_valid),
      .end_peer_i(end_peer),
      .end_seq_i(end_seq),
      .end_intact_i(end_intact),
      .end_refused_i(end_refused),
      .end_overrun_i(end_overrun),
      .reset_i(stream_reset),
      .ack_peer_i(PeerIdxW'(link_peer_i)),
      .ack_req_kind_o(ack_req_kind),
      .ack_req_seq_o(ack_req_seq),
      .ack_rsp_kind_o(ack_rsp_kind),
      .ack_rsp_seq_o(ack_rsp_seq),
      .pending_o(pending),
      .ack_sent_valid_i(ack_sent_valid_i),
      .ack_sent_peer_i(PeerIdxW'(ack_sent_peer_i)),
      .sent_nak_o(sent_nak),
      .sent_busy_o(sent_busy)
  );

  // frame numbers
  logic [NumFnums-1:0] fnum_free;
  logic fnum_room;
  logic [FnumW-1:0] fnum_pick;
  logic start_take;
  logic start_started;

  // A frame takes the lowest free number. While another source holds the claim, one free number
  // is kept for the claimant's frame.
  assign fnum_free = ~rsv_i.fnum_busy & ~fnum_open_i;

  always_comb begin
    fnum_pick = '0;
    for (int f = NumFnums - 1; f >= 0; f--) begin
      if (fnum_free[f]) fnum_pick = FnumW'(f);
    end
    if (claim_i.valid && (claim_i.src != start.src)) begin
      fnum_room = (fnum_free & (fnum_free - 1'b1)) != '0;
    end else begin
      fnum_room = fnum_free != '0;
    end
  end

  assign start_take = start_current && (item_q[0].req_frame || item_q[0].rsp_frame) && check_take;
  assign start_started = start_take && item_q[0].req_frame && fnum_room;

  // -------------------------------------------------------------------------
  // Frame state, this beat's slot 0 included
  // -------------------------------------------------------------------------

  logic [PeerW-1:0] cur_src_q;
  logic cur_current_q;
  logic cur_take_q;
  logic cur_newer_q;
  logic cur_started_q;
  logic [FnumW-1:0] cur_fnum_q;
  logic [SeqWireW-1:0] cur_seq_q;
  ack_in_t cur_ack_q;
  logic cur_killed_q;
  logic cur_bad_q;
  logic cur_refused_q;

  logic [PeerW-1:0] frame_src;
  logic frame_current;
  logic frame_take;
  logic frame_newer;
  logic frame_started;
  logic [FnumW-1:0] frame_fnum;
  logic [SeqWireW-1:0] frame_seq;
  ack_in_t frame_ack;
  logic frame_killed;
  logic frame_bad_before;
  logic frame_refused_before;

  always_comb begin
    frame_src = cur_src_q;
    frame_current = cur_current_q;
    frame_take = cur_take_q;
    frame_newer = cur_newer_q;
    frame_started = cur_started_q;
    frame_fnum = cur_fnum_q;
    frame_seq = cur_seq_q;
    frame_ack = cur_ack_q;
    frame_killed = cur_killed_q;
    frame_bad_before = cur_bad_q;
    frame_refused_before = cur_refused_q;
    if (is_start) begin
      frame_src = start.src;
      frame_current = start_current;
      frame_take = start_take;
      frame_newer = check_newer;
      frame_started = start_started;
      frame_fnum = fnum_pick;
      frame_seq = start.seq;
      frame_ack = '{
          peer: start.src,
          req_kind: start.req_ack_kind,
          req_seq: start.req_ack_seq,
          rsp_kind: start.rsp_ack_kind,
          rsp_seq: start.rsp_ack_seq
      };
      frame_killed = 1'b0;
      frame_bad_before = 1'b0;
      frame_refused_before = start_take && item_q[0].req_frame && !start_started;
    end
  end

  // -------------------------------------------------------------------------
  // Reservations of the beat's request elements
  // -------------------------------------------------------------------------

  logic [SlotsPerBeat-1:0] bad_through;
  logic [SlotsPerBeat-1:0] reserve;
  logic refused_now;
  logic [SlotsPerBeat-1:0][LinesPerBlock-1:0] unit_need;
  logic frame_admit;

  assign frame_admit = frame_started && !frame_killed && !frame_refused_before;

  hsk_rx_reserve #(
      .Cfg(Cfg)
  ) u_reserve (
      .clk_i,
      .rst_ni,
      .is_req_i(is_req),
      .crc_bad_i(crc_bad),
      .elem_i(elem),
      .src_i(frame_src),
      .admit_i(frame_admit),
      .bad_before_i(frame_bad_before),
      .rsv_i,
      .claim_i,
      .rd_push_i,
      .rd_push_lines_i,
      .wr_push_i,
      .wr_push_atomic_i,
      .wr_push_lines_i,
      .reserve_o(reserve),
      .bad_through_o(bad_through),
      .refused_o(refused_now),
      .unit_need_o(unit_need)
  );

  assign req_elem_o   = is_req;
  assign reserve_o    = reserve;
  assign elem_o       = elem;
  assign elem_src_o   = frame_src;
  assign elem_fnum_o  = frame_fnum;
  assign fnum_alloc_o = start_started;

  // -------------------------------------------------------------------------
  // Frame end
  // -------------------------------------------------------------------------

  logic frame_intact;
  logic frame_refused;
  logic req_accept;
  logic rsp_accept;
  logic end_live;
  logic end_down;

  assign frame_intact = !fin.fcs_bad && !fin.early_end && !fin.malformed &&
      !bad_through[SlotsPerBeat-1] && !frame_killed;
  assign frame_refused = frame_refused_before || refused_now;
  assign req_accept = frame_started && frame_intact && !frame_refused;
  assign rsp_accept = frame_take && frame_intact && !fin.overrun;
  assign end_live = is_end && frame_current && !frame_killed;
  assign end_down = peer_down_valid_i && (peer_down_peer_i == frame_src);

  // The stream takes the frame's end a cycle later, which keeps the end update off the next frame's
  // check. The stream sees that update in the cycle it is made. A peer down in the cycle of the
  // decision cancels it, because the reset must win. The frame's own session record is a reset of
  // the same cycle too, but that one must come first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid <= '0;
      end_peer <= '0;
      end_seq <= '0;
      end_intact <= '0;
      end_refused <= '0;
      end_overrun <= '0;
    end else begin
      end_valid[0] <= end_live && req_frame && !end_down;
      end_valid[1] <= end_live && rsp_frame && !end_down;
      end_peer <= {2{PeerIdxW'(frame_src)}};
      end_seq <= {2{SeqW'(frame_seq)}};
      end_intact <= {2{frame_intact}};
      end_refused[0] <= frame_refused;
      end_refused[1] <= 1'b0;
      end_overrun[0] <= 1'b0;
      end_overrun[1] <= fin.overrun;
    end
  end

  // elements of the frame with a good CRC, by kind, for the target's claim on a refusal
  logic [FrameElemW-1:0] cur_reads_q;
  logic [FrameElemW-1:0] cur_writes_q;
  logic [FrameElemW-1:0] cur_atomics_q;
  logic [LinesPerBlock-1:0][FrameElemW-1:0] cur_line_units_q;
  logic [FrameElemW-1:0] frame_reads;
  logic [FrameElemW-1:0] frame_writes;
  logic [FrameElemW-1:0] frame_atomics;
  logic [LinesPerBlock-1:0][FrameElemW-1:0] frame_line_units;

  always_comb begin
    frame_reads      = is_start ? '0 : cur_reads_q;
    frame_writes     = is_start ? '0 : cur_writes_q;
    frame_atomics    = is_start ? '0 : cur_atomics_q;
    frame_line_units = is_start ? '0 : cur_line_units_q;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (is_req[j] && !crc_bad[j]) begin
        unique case (elem[j].kind)
          ElemRdReq: frame_reads = frame_reads + 1'b1;
          ElemWrReq: frame_writes = frame_writes + 1'b1;
          default:   frame_atomics = frame_atomics + 1'b1;
        endcase
        frame_line_units[0] = frame_line_units[0] + FrameElemW'(unit_need[j][0]);
        frame_line_units[1] = frame_line_units[1] + FrameElemW'(unit_need[j][1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_reads_q <= '0;
      cur_writes_q <= '0;
      cur_atomics_q <= '0;
      cur_line_units_q <= '0;
      refusal_o <= '0;
    end else begin
      if (valid_q != '0) begin
        cur_reads_q <= frame_reads;
        cur_writes_q <= frame_writes;
        cur_atomics_q <= frame_atomics;
        cur_line_units_q <= frame_line_units;
      end
      refusal_o <= '{
          valid: end_live && req_frame && frame_intact && frame_take && frame_refused && !end_down,
          src: frame_src,
          reads: frame_reads,
          writes: frame_writes,
          atomics: frame_atomics,
          line_units: frame_line_units
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_src_q <= '0;
      cur_current_q <= 1'b0;
      cur_take_q <= 1'b0;
      cur_newer_q <= 1'b0;
      cur_started_q <= 1'b0;
      cur_fnum_q <= '0;
      cur_seq_q <= '0;
      cur_ack_q <= '0;
      cur_killed_q <= 1'b0;
      cur_bad_q <= 1'b0;
      cur_refused_q <= 1'b0;
      fdec_valid_o <= 1'b0;
      fdec_o <= '0;
      ack_in_valid_o <= 1'b0;
      ack_in_o <= '0;
    end else begin
      if (valid_q != '0) begin
        cur_src_q <= frame_src;
        cur_current_q <= frame_current;
        cur_take_q <= frame_take;
        cur_newer_q <= frame_newer;
        cur_started_q <= frame_started;
        cur_fnum_q <= frame_fnum;
        cur_seq_q <= frame_seq;
        cur_ack_q <= frame_ack;
        cur_killed_q <= frame_killed;
        cur_bad_q <= bad_through[SlotsPerBeat-1];
        cur_refused_q <= frame_refused;
      end
      if (peer_down_valid_i && (peer_down_peer_i == frame_src) && !is_start) begin
        cur_killed_q <= 1'b1;
      end
      fdec_valid_o <= is_end && req_frame && frame_started;
      fdec_o <= '{fnum: frame_fnum, accept: req_accept};
      ack_in_valid_o <= end_live && !fin.fcs_bad;
      ack_in_o <= frame_ack;
    end
  end

  // session pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sess_answer_valid_o  <= 1'b0;
      sess_answer_peer_o   <= '0;
      sess_restart_valid_o <= 1'b0;
      sess_restart_peer_o  <= '0;
    end else begin
      sess_answer_valid_o  <= start_live && (sess_record || !sess_echo_ok || start.ask);
      sess_answer_peer_o   <= start.src;
      sess_restart_valid_o <= stream_reset_sess && !sess_first;
      sess_restart_peer_o  <= start.src;
    end
  end

  // -------------------------------------------------------------------------
  // Lines of writes that are not pushed
  // -------------------------------------------------------------------------

  hsk_rx_line_return u_line_return (
      .clk_i,
      .rst_ni,
      .is_req_i(is_req),
      .reserve_i(reserve),
      .elem_i(elem),
      .free_valid_o(land_free_valid_o),
      .free_line_o(land_free_line_o)
  );

  // -------------------------------------------------------------------------
  // Response lane items
  // -------------------------------------------------------------------------

  hsk_rx_rsp_feed #(
      .NumPeers(NumPeers)
  ) u_rsp_feed (
      .clk_i,
      .rst_ni,
      .valid_i(valid_q),
      .item_i(item_q),
      .elem_i(elem),
      .is_start_i(is_start),
      .rsp_frame_i(rsp_frame),
      .rsp_tag_i(start.rsp_tag),
      .src_i(frame_src),
      .take_i(frame_take),
      .take_held_i(cur_take_q),
      .killed_i(frame_killed),
      .bad_through_i(bad_through),
      .accept_i(rsp_accept),
      .stream_reset_i(stream_reset),
      .push_o(rsp_push_o),
      .item_o(rsp_item_o),
      .reset_gen_o
  );

  // -------------------------------------------------------------------------
  // Counter events
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o <= '0;
      count_o.hdr_crc <= hdr_crc_bad_q;
      count_o.session <= is_start && (sess_stale || !sess_echo_ok);
      if (end_live) begin
        if (fin.fcs_bad) count_o.fcs <= 1'b1;
        else if (fin.early_end) count_o.truncated <= 1'b1;
        else if (fin.malformed || bad_through[SlotsPerBeat-1]) count_o.elem_crc <= 1'b1;
        else if ((req_frame || rsp_frame) && !frame_take) begin
          count_o.seq_gap   <= frame_newer;
          count_o.duplicate <= !frame_newer;
        end else if ((req_frame && frame_refused) || (rsp_frame && fin.overrun)) begin
          count_o.refused <= 1'b1;
        end
      end
      // counted as they go out with a frame, once per frame
      count_o.nak_tx  <= '{valid: sent_nak, peer: ack_sent_peer_i};
      count_o.busy_tx <= '{valid: sent_busy, peer: ack_sent_peer_i};
    end
  end

  // -------------------------------------------------------------------------
  // Link state for tx
  // -------------------------------------------------------------------------

  always_comb begin
    link_state_o = '{
        req_kind: ack_req_kind,
        req_seq: SeqWireW'(ack_req_seq),
        rsp_kind: ack_rsp_kind,
        rsp_seq: SeqWireW'(ack_rsp_seq),
        own_sess: link_own_sess,
        peer_sess: link_peer_sess,
        peer_sess_valid: link_peer_sess_valid,
        sess_up: sess_up[PeerIdxW'(link_peer_i)]
    };
    ack_pending_o = '0;
    sess_up_o = '0;
    ack_pending_o[NumPeers-1:0] = pending;
    sess_up_o[NumPeers-1:0] = sess_up;
  end

  // The frame end that the streams take in this cycle, straight from its registers. Any news of
  // that frame is pending from the next cycle, and nothing else raises a pending bit.
  assign ack_next_valid_o = end_valid != '0;
  assign ack_next_peer_o  = PeerW'(end_peer[0]);

`ifndef SYNTHESIS
  a_start_in_lane_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q[SlotsPerBeat-1:1] & {item_q[3].is_start, item_q[2].is_start, item_q[1].is_start})
      == '0);
  a_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_frame && rsp_frame));
`endif

endmodule
