// Element pipeline: takes one item a cycle from the parser in arrival order.
// Stage 0 registers the item and starts the guard lookup from that register, stage 1 checks
// sessions and the stream at a frame's slot 0 and reserves target resources for each element, and
// stage 2 pushes elements with the guard result and ends the frame. A response frame's end then
// waits until its data has been written, and items of later response frames wait behind it, so
// complete sees the headers of one frame at a time.
module hsk_rx_elem
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  csr_cfg_t                                   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // items
    input  logic                                       item_valid_i,
    input  rx_item_t                                   item_i,
    output logic                                       item_ready_o,
    // link state to tx
    input  logic         [   PeerW-1:0]                link_peer_i,
    output link_state_t                                link_state_o,
    output logic         [MaxPeers-1:0]                ack_pending_o,
    output logic         [MaxPeers-1:0]                sess_up_o,
    input  logic                                       ack_sent_valid_i,
    input  logic         [   PeerW-1:0]                ack_sent_peer_i,
    output logic                                       ack_in_valid_o,
    output ack_in_t                                    ack_in_o,
    output logic                                       sess_answer_valid_o,
    output logic         [   PeerW-1:0]                sess_answer_peer_o,
    output logic                                       sess_restart_valid_o,
    output logic         [   PeerW-1:0]                sess_restart_peer_o,
    input  logic                                       peer_down_valid_i,
    input  logic         [   PeerW-1:0]                peer_down_peer_i,
    // response headers to complete
    output logic                                       rsp_hdr_valid_o,
    output cpl_rsp_t                                   rsp_hdr_o,
    input  logic                                       rsp_hdr_ok_i,
    output logic                                       rsp_fend_valid_o,
    output logic                                       rsp_fend_accept_o,
    // response data writer
    output logic                                       rsp_begin_o,
    output logic         [ RspTagW-1:0]                rsp_tag_o,
    output logic                                       resolve_valid_o,
    output logic         [ElemIdxW-1:0]                resolve_idx_o,
    output logic                                       resolve_ok_o,
    output logic         [  RdTagW-1:0]                resolve_rtag_o,
    output logic                                       resolve_all_o,
    input  logic                                       rsp_busy_i,
    // guard
    output logic                                       guard_req_valid_o,
    output guard_req_t                                 guard_req_o,
    input  logic                                       guard_rsp_valid_i,
    input  guard_rsp_t                                 guard_rsp_i,
    output logic                                       frame_boundary_o,
    // target
    output logic                                       rd_elem_valid_o,
    output tgt_rd_elem_t                               rd_elem_o,
    output logic                                       wr_elem_valid_o,
    output tgt_wr_elem_t                               wr_elem_o,
    output logic                                       fend_valid_o,
    output tgt_fend_t                                  fend_o,
    input  tgt_rsv_t                                   rsv_i,
    // landing lines of writes that were not pushed
    output logic         [         1:0]                land_free_valid_o,
    output logic         [         1:0][LandLineW-1:0] land_free_line_o
);

  localparam int unsigned NumPeers = Cfg.NumPeers;
  localparam int unsigned SeqW = Cfg.SeqW;
  localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1;

  // -------------------------------------------------------------------------
  // Stage 0: issue and guard lookup
  // -------------------------------------------------------------------------

  logic p0_valid_q;
  rx_item_t p0_item_q;
  logic p1_valid_q;
  rx_item_t p1_item_q;
  logic p2_valid_q;
  rx_item_t p2_item_q;

  logic p0_rsp_end;
  logic p1_rsp_end;
  logic p2_rsp_end;
  logic rsp_wait_q;
  logic stall;
  logic issue;
  // verilator lint_off UNUSEDSIGNAL
  // each stage reads only the fields it needs
  rx_elem_t p0_elem;
  // verilator lint_on UNUSEDSIGNAL

  assign p0_rsp_end = p0_valid_q && p0_item_q.is_end && p0_item_q.rsp_frame;
  assign p1_rsp_end = p1_valid_q && p1_item_q.is_end && p1_item_q.rsp_frame;
  assign p2_rsp_end = p2_valid_q && p2_item_q.is_end && p2_item_q.rsp_frame;
  assign stall = item_i.rsp_frame && (p0_rsp_end || p1_rsp_end || p2_rsp_end || rsp_wait_q);
  assign item_ready_o = !stall;
  assign issue = item_valid_i && !stall;

  // The lookup starts from the stage 0 register rather than from the item queue, because the
  // queue passes a new item straight through from the parser and the guard needs its macro
  // address early in the cycle.
  assign p0_elem = item_elem(p0_item_q);

  assign guard_req_valid_o = p0_valid_q && p0_item_q.is_elem && p0_item_q.req_frame;
  assign frame_boundary_o = p0_valid_q && p0_item_q.is_start && p0_item_q.req_frame;

  always_comb begin
    guard_req_o = '{
        kind: ReqRead,
        part: p0_elem.part,
        block: p0_elem.block,
        first_byte: p0_elem.first_byte,
        last_byte: p0_elem.last_byte
    };
    if (p0_elem.kind == ElemWrReq) guard_req_o.kind = ReqWrite;
    if (p0_elem.kind == ElemAtReq) guard_req_o.kind = ReqAtomic;
  end

  // -------------------------------------------------------------------------
  // Stage 1: sessions, stream check and reservations
  // -------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // each stage reads only the fields it needs
  rx_start_t p1_start;
  rx_elem_t p1_elem;
  // verilator lint_on UNUSEDSIGNAL
  logic p1_is_start;
  logic p1_is_elem;

  assign p1_start = item_start(p1_item_q);
  assign p1_elem = item_elem(p1_item_q);
  assign p1_is_start = p1_valid_q && p1_item_q.is_start;
  assign p1_is_elem = p1_valid_q && p1_item_q.is_elem;

  // frame being processed
  logic [PeerW-1:0] cur_src_q;
  logic cur_current_q;
  logic cur_take_q;
  logic cur_started_q;
  logic [FnumW-1:0] cur_fnum_q;
  logic [SeqWireW-1:0] cur_seq_q;
  ack_in_t cur_ack_q;
  logic cur_killed_q;
  logic acc_bad_q;
  logic acc_refused_q;
  logic [FnumW-1:0] next_fnum_q;

  // session table
  logic sess_stale;
  logic sess_record;
  logic sess_first;
  logic sess_echo_ok;
  logic [PeerIdxW-1:0] p1_src;
  sess_t link_own_sess;
  sess_t link_peer_sess;
  logic link_peer_sess_valid;
  logic [NumPeers-1:0] sess_up;

  assign p1_src = PeerIdxW'(p1_start.src);

  hsk_rx_session #(
      .NumPeers(NumPeers)
  ) u_session (
      .clk_i,
      .rst_ni,
      .incarnation_i(cfg_i.incarnation),
      .check_valid_i(p1_is_start),
      .check_peer_i(p1_src),
      .check_src_sess_i(p1_start.src_sess),
      .check_echo_valid_i(p1_start.echo_valid),
      .check_echo_sess_i(p1_start.echo_sess),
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

  assign start_live = p1_is_start && !sess_stale;
  assign start_current = start_live && sess_echo_ok;
  assign stream_reset_sess = start_live && sess_record;

  always_comb begin
    stream_reset = '0;
    if (stream_reset_sess) stream_reset[p1_src] = 1'b1;
    if (peer_down_valid_i) stream_reset[PeerIdxW'(peer_down_peer_i)] = 1'b1;
  end

  // streams
  logic check_take;
  logic [1:0] end_valid;
  logic [1:0][PeerIdxW-1:0] end_peer;
  logic [1:0][SeqW-1:0] end_seq;
  logic [1:0] end_intact;
  logic [1:0] end_refused;
  ack_kind_e ack_req_kind;
  logic [SeqW-1:0] ack_req_seq;
  ack_kind_e ack_rsp_kind;
  logic [SeqW-1:0] ack_rsp_seq;
  logic [NumPeers-1:0] pending;

  hsk_rx_stream #(
      .NumPeers(NumPeers),
      .SeqW(SeqW)
  ) u_stream (
      .clk_i,
      .rst_ni,
      .check_peer_i(p1_src),
      .check_rsp_i(p1_item_q.rsp_frame),
      .check_seq_i(SeqW'(p1_start.seq)),
      .check_take_o(check_take),
      .end_valid_i(end_valid),
      .end_peer_i(end_peer),
      .end_seq_i(end_seq),
      .end_intact_i(end_intact),
      .end_refused_i(end_refused),
      .reset_i(stream_reset),
      .ack_peer_i(PeerIdxW'(link_peer_i)),
      .ack_req_kind_o(ack_req_kind),
      .ack_req_seq_o(ack_req_seq),
      .ack_rsp_kind_o(ack_rsp_kind),
      .ack_rsp_seq_o(ack_rsp_seq),
      .pending_o(pending),
      .ack_sent_valid_i(ack_sent_valid_i),
      .ack_sent_peer_i(PeerIdxW'(ack_sent_peer_i))
  );

  logic start_take;
  logic start_started;

  assign start_take = start_current && !p1_item_q.is_elem &&
      (p1_item_q.req_frame || p1_item_q.rsp_frame) && check_take;
  assign start_started = start_take && p1_item_q.req_frame && !rsv_i.fnum_busy[next_fnum_q];

  // reservations, counting the push leaving stage 2 in this cycle
  logic p2_push;
  logic p2_push_q;

  function automatic logic [3:0] needs(input elem_kind_e kind);
    // {entry, unit, hazard, queue}
    unique case (kind)
      ElemRdReq: return 4'b1101;
      ElemWrReq: return 4'b1011;
      ElemAtReq: return 4'b1111;
      default:   return 4'b0000;
    endcase
  endfunction

  logic [3:0] p1_need;
  logic [3:0] p2_need;
  logic p1_read;
  logic p2_read;
  logic signed [RspEntryW+1:0] avail_entries;
  logic signed [RspUnitW+1:0] avail_units;
  logic signed [$clog2(HazardEntries)+1:0] avail_hazards;
  logic signed [8:0] avail_rd_queue;
  logic signed [8:0] avail_wr_queue;
  logic rsv_ok;

  assign p1_need = needs(p1_elem.kind);
  assign p2_need = p2_push ? needs(item_elem(p2_item_q).kind) : 4'b0000;
  assign p1_read = (p1_elem.kind == ElemRdReq);
  assign p2_read = (item_elem(p2_item_q).kind == ElemRdReq);

  assign avail_entries = $signed({1'b0, rsv_i.rsp_entries}) - (RspEntryW + 2)'(p2_need[3]);
  assign avail_units = $signed({1'b0, rsv_i.rsp_units}) - (RspUnitW + 2)'(p2_need[2]);
  assign avail_hazards = $signed({1'b0, rsv_i.hazards}) - ($clog2(HazardEntries) + 2)'(p2_need[1]);
  assign avail_rd_queue = $signed({1'b0, rsv_i.rd_queue}) - 9'(p2_need[0] && p2_read);
  assign avail_wr_queue = $signed({1'b0, rsv_i.wr_queue}) - 9'(p2_need[0] && !p2_read);

  assign rsv_ok = (!p1_need[3] || avail_entries > 0) && (!p1_need[2] || avail_units > 0) &&
      (!p1_need[1] || avail_hazards > 0) && (!p1_need[0] || !p1_read || avail_rd_queue > 0) &&
      (!p1_need[0] || p1_read || avail_wr_queue > 0) && (p1_elem.line_used == '0 || p1_elem.land_ok);

  // elements of the frame in stage 1
  logic elem_push;
  logic elem_send;

  assign elem_push = p1_is_elem && p1_item_q.req_frame && cur_started_q && !cur_killed_q &&
      !acc_bad_q && !acc_refused_q && p1_item_q.crc_ok && rsv_ok;
  assign elem_send = p1_is_elem && p1_item_q.rsp_frame && cur_take_q && !cur_killed_q &&
      !acc_bad_q && p1_item_q.crc_ok;

  assign rsp_hdr_valid_o = elem_send;
  assign rsp_hdr_o = '{
          kind: p1_elem.kind,
          peer: cur_src_q,
          wtag: p1_elem.wtag,
          wgen: p1_elem.wgen,
          rtag: p1_elem.rtag,
          rgen: p1_elem.rgen,
          status: p1_elem.status,
          rot: p1_elem.rot
      };

  assign rsp_begin_o = p1_is_start && p1_item_q.rsp_frame;

  // frame state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_src_q <= '0;
      cur_current_q <= 1'b0;
      cur_take_q <= 1'b0;
      cur_started_q <= 1'b0;
      cur_fnum_q <= '0;
      cur_seq_q <= '0;
      cur_ack_q <= '0;
      cur_killed_q <= 1'b0;
      acc_bad_q <= 1'b0;
      acc_refused_q <= 1'b0;
      next_fnum_q <= '0;
      rsp_tag_o <= '0;
    end else begin
      if (p1_is_start) begin
        cur_src_q <= p1_start.src;
        cur_current_q <= start_current;
        cur_take_q <= start_take;
        cur_started_q <= start_started;
        cur_fnum_q <= next_fnum_q;
        cur_seq_q <= p1_start.seq;
        cur_ack_q <= '{
            peer: p1_start.src,
            req_kind: p1_start.req_ack_kind,
            req_seq: p1_start.req_ack_seq,
            rsp_kind: p1_start.rsp_ack_kind,
            rsp_seq: p1_start.rsp_ack_seq
        };
        cur_killed_q <= 1'b0;
        acc_bad_q <= 1'b0;
        acc_refused_q <= start_take && p1_item_q.req_frame && !start_started;
        if (start_started) next_fnum_q <= next_fnum_q + 1'b1;
        if (p1_item_q.rsp_frame) rsp_tag_o <= p1_start.rsp_tag;
      end
      if (p1_is_elem && !p1_item_q.crc_ok) acc_bad_q <= 1'b1;
      if (p1_is_elem && p1_item_q.req_frame && p1_item_q.crc_ok && !rsv_ok) acc_refused_q <= 1'b1;
      if (peer_down_valid_i && (peer_down_peer_i == cur_src_q) && !p1_is_start) begin
        cur_killed_q <= 1'b1;
      end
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
      sess_answer_valid_o  <= start_live && (sess_record || !sess_echo_ok || p1_start.ask);
      sess_answer_peer_o   <= p1_start.src;
      sess_restart_valid_o <= stream_reset_sess && !sess_first;
      sess_restart_peer_o  <= p1_start.src;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: pushes and frame end
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_push_q  <= 1'b0;
    end else begin
      p0_valid_q <= issue;
      p1_valid_q <= p0_valid_q;
      p2_valid_q <= p1_valid_q;
      p2_push_q  <= elem_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) p0_item_q <= item_i;
    if (p0_valid_q) p1_item_q <= p0_item_q;
    if (p1_valid_q) p2_item_q <= p1_item_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // each stage reads only the fields it needs
  rx_elem_t p2_elem;
  // verilator lint_on UNUSEDSIGNAL
  logic p2_write;
  logic p2_sent_q;

  assign p2_elem = item_elem(p2_item_q);
  assign p2_push = p2_valid_q && p2_push_q;
  assign p2_write = (p2_elem.kind == ElemWrReq) || (p2_elem.kind == ElemAtReq);

  assign rd_elem_valid_o = p2_push && !p2_write;
  assign wr_elem_valid_o = p2_push && p2_write;

  assign rd_elem_o = '{
          fnum: cur_fnum_q,
          src: cur_src_q,
          part: p2_elem.part,
          rtag: p2_elem.rtag,
          rgen: p2_elem.rgen,
          block: guard_rsp_i.block,
          first_byte: p2_elem.first_byte,
          last_byte: p2_elem.last_byte,
          guard_ok: guard_rsp_i.ok,
          epoch: guard_rsp_i.epoch
      };

  assign wr_elem_o = '{
          fnum: cur_fnum_q,
          src: cur_src_q,
          part: p2_elem.part,
          is_atomic: (p2_elem.kind == ElemAtReq),
          wtag: p2_elem.wtag,
          wgen: p2_elem.wgen,
          rtag: p2_elem.rtag,
          rgen: p2_elem.rgen,
          block: guard_rsp_i.block,
          first_byte: p2_elem.first_byte,
          last_byte: p2_elem.last_byte,
          atop: p2_elem.atop,
          asize: p2_elem.asize,
          guard_ok: guard_rsp_i.ok,
          epoch: guard_rsp_i.epoch,
          line_used: p2_elem.line_used,
          line: p2_elem.line
      };

  // lines of a write that never reached the target go back to the free list
  always_comb begin
    land_free_valid_o = '0;
    land_free_line_o  = '0;
    if (p2_valid_q && p2_item_q.is_elem && p2_item_q.req_frame && p2_elem.land_ok && !p2_push) begin
      for (int l = 0; l < LinesPerBlock; l++) begin
        if (p2_elem.line_used[l]) begin
          land_free_valid_o[p2_elem.line[l][0]] = 1'b1;
          land_free_line_o[p2_elem.line[l][0]]  = p2_elem.line[l];
        end
      end
    end
  end

  // response element results for the data writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_sent_q <= 1'b0;
    end else begin
      p2_sent_q <= elem_send;
    end
  end

  assign resolve_valid_o = p2_valid_q && p2_item_q.is_elem && p2_item_q.rsp_frame;
  assign resolve_idx_o = p2_elem.elem_idx;
  assign resolve_ok_o = p2_sent_q && rsp_hdr_ok_i && p2_elem.has_data;
  assign resolve_rtag_o = p2_elem.rtag;
  assign resolve_all_o = rsp_wait_q;

  // frame end
  logic frame_end;
  logic frame_intact;
  logic req_accept;
  logic end_live;

  assign frame_end = p2_valid_q && p2_item_q.is_end;
  assign frame_intact = !p2_item_q.fin.fcs_bad && !p2_item_q.fin.early_end &&
      !p2_item_q.fin.malformed && !acc_bad_q && !cur_killed_q;
  assign req_accept = cur_started_q && frame_intact && !acc_refused_q && !p2_item_q.fin.overrun;
  assign end_live = frame_end && cur_current_q && !cur_killed_q;

  assign fend_valid_o = frame_end && p2_item_q.req_frame && cur_started_q;
  assign fend_o = '{fnum: cur_fnum_q, accept: req_accept};

  assign ack_in_valid_o = end_live && !p2_item_q.fin.fcs_bad;
  assign ack_in_o = cur_ack_q;

  // a response frame ends once its data is in the read-data buffer
  logic [PeerIdxW-1:0] wait_peer_q;
  logic [SeqW-1:0] wait_seq_q;
  logic wait_live_q;
  logic wait_intact_q;
  logic wait_accept_q;
  logic rsp_done;

  assign rsp_done = rsp_wait_q && !rsp_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= 1'b0;
      wait_peer_q <= '0;
      wait_seq_q <= '0;
      wait_live_q <= 1'b0;
      wait_intact_q <= 1'b0;
      wait_accept_q <= 1'b0;
    end else begin
      if (rsp_done) rsp_wait_q <= 1'b0;
      if (frame_end && p2_item_q.rsp_frame) begin
        rsp_wait_q <= 1'b1;
        wait_peer_q <= PeerIdxW'(cur_src_q);
        wait_seq_q <= SeqW'(cur_seq_q);
        wait_live_q <= end_live;
        wait_intact_q <= frame_intact && !p2_item_q.fin.overrun;
        wait_accept_q <= cur_take_q && frame_intact && !p2_item_q.fin.overrun;
      end else if (rsp_wait_q && stream_reset[wait_peer_q]) begin
        wait_live_q   <= 1'b0;
        wait_accept_q <= 1'b0;
      end
    end
  end

  // A session restart in the very cycle of the end does not refuse the frame: the reset wins over
  // the stream update, and complete hears of the restart a cycle later.
  assign rsp_fend_valid_o  = rsp_done;
  assign rsp_fend_accept_o = wait_accept_q;

  // stream updates, one per class
  always_comb begin
    end_valid[0] = end_live && p2_item_q.req_frame;
    end_peer[0] = PeerIdxW'(cur_src_q);
    end_seq[0] = SeqW'(cur_seq_q);
    end_intact[0] = frame_intact;
    end_refused[0] = acc_refused_q || p2_item_q.fin.overrun;
    end_valid[1] = rsp_done && wait_live_q;
    end_peer[1] = wait_peer_q;
    end_seq[1] = wait_seq_q;
    end_intact[1] = wait_intact_q;
    end_refused[1] = 1'b0;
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

`ifndef SYNTHESIS
  a_guard_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_push |-> guard_rsp_valid_i);
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_elem_valid_o && wr_elem_valid_o));
  // exactly one fend for every started request frame
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else if (p1_is_start && start_started) open_q <= 1'b1;
    else if (fend_valid_o) open_q <= 1'b0;
  end

  a_fend_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fend_valid_o |-> open_q);
  a_start_after_fend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p1_is_start && start_started |-> !open_q || fend_valid_o);
  a_one_rsp_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_rsp_end |-> !rsp_wait_q);
  a_no_push_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fend_valid_o |=> !(rd_elem_valid_o || wr_elem_valid_o) || $past(
      p1_valid_q
  ));
  a_rsv_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      avail_entries >= 0 && avail_units >= 0 && avail_hazards >= 0 &&
      avail_rd_queue >= 0 && avail_wr_queue >= 0);
  a_rsp_behind_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p1_valid_q && p1_item_q.rsp_frame |-> !p2_rsp_end && !rsp_wait_q);
  a_rsp_behind_end_p0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p0_valid_q && p0_item_q.rsp_frame |-> !p1_rsp_end && !p2_rsp_end && !rsp_wait_q);
`endif

endmodule
