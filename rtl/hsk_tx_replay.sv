// Replay control: sequence numbers, frame chains, acknowledgements, go-back-N and line accounting.
//
// Each (peer, class) stream keeps its next sequence number, the frames sent but not acknowledged,
// and the frames acknowledged whose lines are still to be returned. A stream's lines form one
// chain from its oldest unreturned frame to the frame being built. A cumulative acknowledgement
// moves frames from unacknowledged to returnable, and a walker hands their lines back one a cycle.
// A NAK, a BUSY after its backoff or a timer expiry marks the stream for replay, and one replay
// engine at a time locks a stream and hands its chain to the packer from the oldest unacknowledged
// frame to the newest.
module hsk_tx_replay
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    // elements that can sit between acceptance and the frame builder
    parameter int unsigned MaxInflight = 8,
    localparam int unsigned NumLines = Cfg.NumReplayLines,
    localparam int unsigned LineW = $clog2(NumLines),
    localparam int unsigned CountW = $clog2(NumLines + 1),
    localparam int unsigned SeqW = Cfg.SeqW,
    localparam int unsigned NumPeers = Cfg.NumPeers,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned NumStreams = 2 * NumPeers,
    localparam int unsigned StreamW = PeerIdxW + 1,
    localparam int unsigned InflightW = $clog2(MaxInflight + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // line reservations of accepted elements
    input  logic                                 rsv_valid_i,
    input  logic                                 rsv_rsp_i,
    input  logic    [           1:0]             rsv_lines_i,
    input  logic                                 release_valid_i,
    input  logic                                 release_rsp_i,
    input  logic    [           6:0]             release_lines_i,
    output logic    [           1:0][CountW-1:0] avail_o,
    // window room per stream
    input  logic    [ InflightW-1:0]             inflight_i,
    output logic    [NumStreams-1:0]             win_ok_o,
    // frames from the builder
    input  logic                                 start_valid_i,
    input  logic                                 start_cancel_i,
    input  logic    [   StreamW-1:0]             start_stream_i,
    output logic    [      SeqW-1:0]             start_seq_o,
    input  logic                                 beat_valid_i,
    input  logic                                 beat_first_i,
    input  logic                                 beat_last_i,
    // link events
    input  logic                                 ack_in_valid_i,
    input  ack_in_t                              ack_in_i,
    input  logic                                 restart_valid_i,
    input  logic    [     PeerW-1:0]             restart_peer_i,
    // retransmit timers and backoff, ticking every quarter interval
    input  logic                                 rtx_tick_i,
    input  logic                                 backoff_tick_i,
    input  logic    [    RetryW-1:0]             retry_limit_i,
    output logic    [NumStreams-1:0]             hold_o,
    output logic    [  NumPeers-1:0]             expired_o,
    output logic    [  NumPeers-1:0]             expiry_o,
    // replay frames to the packer
    output logic                                 rp_active_o,
    output logic    [   StreamW-1:0]             rp_stream_o,
    output logic                                 rp_valid_o,
    output logic    [      SeqW-1:0]             rp_seq_o,
    output logic    [     LineW-1:0]             rp_line_o,
    input  logic                                 rp_start_i,
    input  logic                                 rp_read_i,
    input  logic    [     LineW-1:0]             rp_next_i,
    input  logic                                 rp_eof_i,
    // replay buffer
    output logic                                 alloc_valid_o,
    input  logic    [     LineW-1:0]             alloc_line_i,
    output logic                                 alloc_eof_o,
    output logic                                 link_valid_o,
    output logic    [     LineW-1:0]             link_line_o,
    output logic                                 free_valid_o,
    output logic    [     LineW-1:0]             free_line_o,
    input  logic    [    CountW-1:0]             free_count_i,
    output logic    [     LineW-1:0]             look_line_o,
    input  logic    [     LineW-1:0]             look_next_i,
    input  logic                                 look_eof_i
);

  localparam int unsigned Quarter = NumLines / 4;
  localparam int unsigned Window = 2 ** (SeqW - 1);
  // a stream never holds more frames than lines
  localparam int unsigned MaxFrames = (Window < NumLines) ? Window : NumLines;
  localparam int unsigned FrameCntW = $clog2(MaxFrames + 1);
  // Timers count quarter intervals from a free-running tick, so an expiry comes between 1 and 1.25
  // intervals after the timer was restarted.
  localparam int unsigned ExpiryTicks = 5;
  localparam int unsigned AgeW = $clog2(ExpiryTicks + 1);

  // per-stream state
  logic [SeqW-1:0] seq_q[NumStreams];
  logic [FrameCntW-1:0] unacked_q[NumStreams];
  // oldest unacknowledged frame, always seq_q - unacked_q
  logic [SeqW-1:0] base_q[NumStreams];
  logic [FrameCntW-1:0] returnable_q[NumStreams];
  logic [LineW-1:0] head_q[NumStreams];
  logic [LineW-1:0] tail_q[NumStreams];
  logic [NumStreams-1:0] chained_q;

  // the one frame being built
  logic building_q;
  logic stale_q;
  logic [StreamW-1:0] build_stream_q;

  // lines held per class, reserved or written
  logic [1:0][CountW-1:0] held_q;
  logic release_valid_q;
  logic release_rsp_q;
  logic [6:0] release_lines_q;

  // walker
  logic [StreamW-1:0] walk_stream_q;
  logic walk_loaded_q;
  logic walk_valid;
  logic [LineW-1:0] walk_line_q;
  logic [NumStreams-1:0] walk_lowest;
  logic [LineW-1:0] walk_head;
  logic walk_empties;
  logic walk_eof;
  logic walk_rsp;
  logic [NumStreams-1:0] returnable_any;
  logic [NumStreams-1:0] returned_last;
  logic walk_done_q;
  logic [StreamW-1:0] walk_done_stream_q;
  logic [StreamW-1:0] walk_pick;
  logic [NumStreams-1:0] walk_upper_q;

  // acknowledgement decode
  logic [1:0] ack_hit;
  logic [1:0][StreamW-1:0] ack_stream;
  logic ack_valid_q;
  ack_in_t ack_q;
  logic [NumPeers-1:0] ack_peer_q;
  logic [1:0][FrameCntW-1:0] ack_kept;
  logic [1:0][FrameCntW-1:0] ack_kept_more;
  logic [1:0][FrameCntW-1:0] ack_returned;
  logic [1:0][FrameCntW-1:0] ack_returned_more;
  logic [1:0][SeqW-1:0] ack_next;

  // go-back-N per stream
  logic [NumStreams-1:0] want_q;
  logic [NumStreams-1:0] backoff_q;
  logic [AgeW-1:0] age_q[NumStreams];
  logic [AgeW-1:0] backoff_age_q[NumStreams];
  logic [RetryW-1:0] tries_q[NumStreams];
  logic [NumStreams-1:0] expired_q;
  logic [NumStreams-1:0] expiry;
  logic [1:0] ack_nak;
  logic [1:0] ack_busy;
  logic [NumStreams-1:0] restarting;
  logic [NumStreams-1:0] ended_any;

  // replay engine
  logic rp_active_q;
  logic [StreamW-1:0] rp_stream_q;
  logic [LineW-1:0] rp_line_q;
  logic [SeqW-1:0] rp_seq_q;
  logic rp_in_frame_q;
  logic rp_abort_q;
  logic [NumStreams-1:0] rp_wanted;
  logic [NumStreams-1:0] rp_ready;
  logic [StreamW-1:0] rp_pick;
  logic [NumStreams-1:0] rp_upper_q;
  logic rp_pick_valid;
  logic rp_sel_valid_q;
  logic [StreamW-1:0] rp_sel_q;
  logic rp_load;
  logic rp_frame_end;
  logic rp_done;
  logic [NumStreams-1:0] locked;

  // appends, always to the stream being built
  logic append_to_chain;
  logic [StreamW-1:0] beat_stream;

  // Round robin as a one-hot vector: the lowest set bit after a position, wrapping to the lowest
  // of all. Both halves go through one prefix OR tree. The usual x & -x is a 128-bit ripple chain,
  // and a select between two such picks waits for the test of the upper half.
  function automatic logic [NumStreams-1:0] after_onehot(input logic [NumStreams-1:0] bits,
                                                         input logic [NumStreams-1:0] after);
    logic [2*NumStreams-1:0] both;
    logic [2*NumStreams-1:0] below;
    logic [2*NumStreams-1:0] first;
    both  = {bits, bits & after};
    below = both << 1;
    for (int shift = 1; shift < 2 * NumStreams; shift *= 2) below |= below << shift;
    first = both & ~below;
    return first[NumStreams-1:0] | first[2*NumStreams-1:NumStreams];
  endfunction

  function automatic logic [StreamW-1:0] stream_of(input logic [PeerW-1:0] peer, input logic rsp);
    return {PeerIdxW'(peer), rsp};
  endfunction

  // -------------------------------------------------------------------------
  // Line accounting
  // -------------------------------------------------------------------------

  // A class may use the shared half and its own quarter, never the quarter the other class has
  // not taken yet.
  for (genvar cls = 0; cls < 2; cls++) begin : gen_avail
    logic [CountW:0] unheld;
    logic [CountW:0] kept_back;
    assign unheld = (CountW + 1)'(NumLines) - (CountW + 1)'(held_q[0]) - (CountW + 1)'(held_q[1]);
    assign kept_back = (held_q[1-cls] >= CountW'(Quarter)) ? '0 :
        (CountW + 1)'(Quarter) - (CountW + 1)'(held_q[1-cls]);
    assign avail_o[cls] = (unheld > kept_back) ? CountW'(unheld - kept_back) : '0;
  end

  // Lines the packer releases come off a cycle late, from a register, so that the packer's frame
  // decision stays off the held counts. The class then has fewer lines available for that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_rsp_q   <= 1'b0;
      release_lines_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_rsp_q   <= release_rsp_i;
      release_lines_q <= release_lines_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < 2; cls++) begin
        held_q[cls] <= held_q[cls]
            + ((rsv_valid_i && rsv_rsp_i == cls[0]) ? CountW'(rsv_lines_i) : '0)
            - ((release_valid_q && release_rsp_q == cls[0]) ? CountW'(release_lines_q) : '0)
            - ((walk_valid && walk_rsp == cls[0]) ? CountW'(1) : '0);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Window
  // -------------------------------------------------------------------------

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_win
    assign win_ok_o[stream] = (int'(unacked_q[stream]) + int'(inflight_i)) < int'(MaxFrames);
  end

  assign start_seq_o = seq_q[start_stream_i];

  // -------------------------------------------------------------------------
  // Acknowledgements
  // -------------------------------------------------------------------------

  // rx's fields are registered here with a one-hot copy of the peer, so that no input reaches the
  // window's subtractions and the stream's values are selected by flops. An acknowledgement thus
  // frees lines, and a NAK or BUSY acts, a cycle after rx reports it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_q <= '0;
      ack_peer_q <= '0;
    end else begin
      ack_valid_q <= ack_in_valid_i && int'(ack_in_i.peer) < NumPeers;
      if (ack_in_valid_i) ack_q <= ack_in_i;
      for (int unsigned peer = 0; peer < NumPeers; peer++) begin
        ack_peer_q[peer] <= ack_in_valid_i && ack_in_i.peer == PeerW'(peer);
      end
    end
  end

  // Every ack kind names the next frame the peer expects, so all three free the frames below it.
  for (genvar cls = 0; cls < 2; cls++) begin : gen_ack
    ack_kind_e kind;
    logic [SeqW-1:0] next_expected;
    logic [SeqW-1:0] base;
    // The window holds fewer than 2^FrameCntW frames, so only the low bits of n are subtracted.
    // Its high bits must equal those of the oldest frame, or exceed them by one when the low
    // bits wrap.
    localparam int unsigned LowW = (FrameCntW < SeqW) ? FrameCntW : SeqW;
    logic [LowW:0] low_diff;
    logic [LowW-1:0] advance;
    logic in_range;
    logic [FrameCntW-1:0] ended;
    logic peer_restarts;

    logic [SeqW-1:0] seq;
    logic [FrameCntW-1:0] unacked;
    logic [FrameCntW-1:0] returnable;

    assign kind = (cls == 0) ? ack_q.req_kind : ack_q.rsp_kind;
    assign next_expected = (cls == 0) ? SeqW'(ack_q.req_seq) : SeqW'(ack_q.rsp_seq);
    assign ack_stream[cls] = stream_of(ack_q.peer, cls[0]);

    // the acknowledged stream's state, as an OR of the peers' under the one-hot copy
    always_comb begin
      base = '0;
      seq = '0;
      unacked = '0;
      returnable = '0;
      for (int unsigned peer = 0; peer < NumPeers; peer++) begin
        if (ack_peer_q[peer]) begin
          base |= base_q[2*peer+cls];
          seq |= seq_q[2*peer+cls];
          unacked |= unacked_q[2*peer+cls];
          returnable |= returnable_q[2*peer+cls];
        end
      end
    end
    assign low_diff = {1'b0, next_expected[LowW-1:0]} - {1'b0, base[LowW-1:0]};
    assign advance  = low_diff[LowW-1:0];
    if (LowW < SeqW) begin : g_high
      logic same_high;
      logic next_high;
      assign same_high = next_expected[SeqW-1:LowW] == base[SeqW-1:LowW];
      assign next_high = next_expected[SeqW-1:LowW] == base[SeqW-1:LowW] + 1'b1;
      assign in_range  = low_diff[LowW] ? next_high : same_high;
    end else begin : g_all_low
      assign in_range = 1'b1;
    end
    assign ended = unacked -
        FrameCntW'(building_q && !stale_q && build_stream_q == ack_stream[cls]);
    assign peer_restarts = restart_valid_i && restart_peer_i == ack_q.peer;
    logic usable;
    // An acknowledgement naming a frame outside the outstanding window is ignored.
    assign usable = ack_valid_q && kind != AckNone && !peer_restarts && in_range &&
        int'(advance) <= int'(ended);
    assign ack_hit[cls] = usable && advance != '0;
    // The counts the acknowledged stream takes if the acknowledgement is used, formed from the
    // stream's flops and the acknowledged number alone, so the window check only selects them.
    // Frames left unacknowledged are the sequence number less n.
    assign ack_kept[cls] = FrameCntW'(seq - next_expected);
    assign ack_kept_more[cls] = ack_kept[cls] + 1'b1;
    assign ack_returned[cls] = returnable + FrameCntW'(advance) -
        FrameCntW'(walk_done_q && walk_done_stream_q == ack_stream[cls]);
    assign ack_returned_more[cls] = ack_returned[cls] + 1'b1;
    assign ack_next[cls] = next_expected;
    assign ack_nak[cls] = usable && kind == AckNak && int'(advance) < int'(ended);
    assign ack_busy[cls] = usable && kind == AckBusy && int'(advance) < int'(ended);
  end

  // -------------------------------------------------------------------------
  // Walker
  // -------------------------------------------------------------------------

  // The walker stays off a stream while it is replayed, because the replay reads its chain.
  // The frame whose last line the walker returned is taken off its stream's count a cycle later,
  // because the end-of-frame flag comes through two table lookups. Until then the count reads
  // one less wherever it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_done_q <= 1'b0;
      walk_done_stream_q <= '0;
    end else begin
      walk_done_q <= walk_valid && walk_eof;
      walk_done_stream_q <= walk_stream_q;
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_returnable
    assign locked[stream] = rp_active_q && rp_stream_q == StreamW'(stream);
    assign returned_last[stream] = walk_done_q && walk_done_stream_q == StreamW'(stream);
    assign returnable_any[stream] = returnable_q[stream] > FrameCntW'(returned_last[stream]) &&
        !locked[stream];
  end

  // Round robin after the stream walked last. The mask of streams above the last one is taken
  // from the walker's flop a cycle late, which keeps the shifter out of the loop. Any returnable
  // stream is a correct pick, so the late mask only shifts the order.
  always_comb begin
    walk_lowest = after_onehot(returnable_any, walk_upper_q);
    walk_pick   = '0;
    walk_head   = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (walk_lowest[stream]) begin
        walk_pick = walk_pick | StreamW'(stream);
        walk_head = walk_head | head_q[stream];
      end
    end
  end

  // The line to return sits in a flop that follows the head of the walked stream, so the chain
  // lookup starts from a register and not from a 128-way select of the heads. It is loaded from
  // the pick, and then follows the next pointer of each line returned.
  assign walk_valid = walk_loaded_q && returnable_any[walk_stream_q];
  assign walk_empties = walk_line_q == tail_q[walk_stream_q];
  assign walk_eof = look_eof_i;
  assign walk_rsp = walk_stream_q[0];
  assign look_line_o = walk_line_q;
  assign free_valid_o = walk_valid;
  assign free_line_o = walk_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_stream_q <= '0;
      walk_loaded_q <= 1'b0;
      walk_line_q   <= '0;
      walk_upper_q  <= {NumStreams{1'b1}} << 1;
    end else begin
      if (!walk_valid) begin
        walk_stream_q <= walk_pick;
        walk_loaded_q <= walk_lowest != '0;
        walk_line_q   <= walk_head;
      end else if (beat_valid_i && beat_stream == walk_stream_q && !append_to_chain) begin
        walk_line_q <= alloc_line_i;
      end else begin
        walk_line_q <= look_next_i;
      end
      walk_upper_q <= ({NumStreams{1'b1}} << walk_stream_q) << 1;
    end
  end

  // -------------------------------------------------------------------------
  // Replay engine
  // -------------------------------------------------------------------------

  // A stream can be replayed once the walker has returned its acknowledged frames, so that the
  // head of its chain is the first line of its oldest unacknowledged frame.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_rp_ready
    assign restarting[stream] = restart_valid_i && int'(restart_peer_i) < NumPeers &&
        PeerIdxW'(restart_peer_i) == PeerIdxW'(stream >> 1);
    assign ended_any[stream] = int'(unacked_q[stream]) >
        int'(building_q && build_stream_q == StreamW'(stream));
    assign rp_wanted[stream] = want_q[stream] && !backoff_q[stream] && ended_any[stream] &&
        returnable_q[stream] == FrameCntW'(returned_last[stream]);
    assign rp_ready[stream] = rp_wanted[stream] && !restarting[stream];
  end

  // The stream is picked a cycle before the replay loads its chain, and is checked again then,
  // so the wide pick and the reads of the picked stream's state fall in different cycles. The
  // pick ignores restarts, which only the check sees, to keep the restart port off the pick.
  always_comb begin
    logic [NumStreams-1:0] lowest;
    lowest = after_onehot(rp_wanted, rp_upper_q);
    rp_pick_valid = !rp_active_q && !rp_load && rp_wanted != '0;
    rp_pick = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (lowest[stream]) rp_pick = rp_pick | StreamW'(stream);
    end
  end

  assign rp_load = rp_sel_valid_q && !rp_active_q && rp_ready[rp_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_sel_valid_q <= 1'b0;
      rp_sel_q <= '0;
    end else begin
      rp_sel_valid_q <= rp_pick_valid;
      rp_sel_q <= rp_pick;
    end
  end

  assign rp_frame_end = rp_read_i && rp_eof_i;
  assign rp_done = rp_active_q && ((rp_frame_end && (rp_seq_q + 1'b1 == seq_q[rp_stream_q] ||
      rp_abort_q || restarting[rp_stream_q])) ||
      (!rp_in_frame_q && !rp_start_i && rp_abort_q));

  assign rp_active_o = rp_active_q;
  assign rp_stream_o = rp_stream_q;
  assign rp_valid_o = rp_active_q && !rp_in_frame_q && !rp_abort_q && !restarting[rp_stream_q] &&
      !backoff_q[rp_stream_q];
  assign rp_seq_o = rp_seq_q;
  assign rp_line_o = rp_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_active_q <= 1'b0;
      rp_stream_q <= '0;
      rp_line_q <= '0;
      rp_seq_q <= '0;
      rp_in_frame_q <= 1'b0;
      rp_abort_q <= 1'b0;
      rp_upper_q <= {NumStreams{1'b1}} << 1;
    end else begin
      if (rp_load) begin
        rp_active_q <= 1'b1;
        rp_stream_q <= rp_sel_q;
        rp_upper_q <= ({NumStreams{1'b1}} << rp_sel_q) << 1;
        rp_line_q <= head_q[rp_sel_q];
        rp_seq_q <= base_q[rp_sel_q];
        rp_abort_q <= 1'b0;
      end else begin
        if (rp_start_i) rp_in_frame_q <= 1'b1;
        if (rp_read_i) rp_line_q <= rp_next_i;
        if (rp_frame_end) begin
          rp_in_frame_q <= 1'b0;
          rp_seq_q <= rp_seq_q + 1'b1;
        end
        // A BUSY or a restart stops the replay at the next frame boundary. A BUSY in the cycle the
        // stream was loaded is seen a cycle later, in its backoff flag.
        if (rp_active_q && (restarting[rp_stream_q] || backoff_q[rp_stream_q] ||
                            ack_busy[rp_stream_q[0]] && ack_stream[rp_stream_q[0]] == rp_stream_q))
          rp_abort_q <= 1'b1;
        if (rp_done) rp_active_q <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Timers, backoff and retries
  // -------------------------------------------------------------------------

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_timer
    logic nak;
    logic busy;
    logic progress;
    logic backoff_over;
    logic replay_over;
    logic timing;

    assign nak = ack_nak[stream%2] && ack_peer_q[stream/2];
    assign busy = ack_busy[stream%2] && ack_peer_q[stream/2];
    assign progress = busy || (ack_hit[stream%2] && ack_peer_q[stream/2]);
    assign replay_over = rp_done && rp_stream_q == StreamW'(stream);
    assign timing = ended_any[stream] && !want_q[stream] && !backoff_q[stream] && !locked[stream];
    assign expiry[stream] = timing && rtx_tick_i && age_q[stream] == AgeW'(ExpiryTicks - 1);
    assign backoff_over = backoff_q[stream] && backoff_tick_i &&
        backoff_age_q[stream] == AgeW'(ExpiryTicks - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        want_q[stream] <= 1'b0;
        backoff_q[stream] <= 1'b0;
        age_q[stream] <= '0;
        backoff_age_q[stream] <= '0;
        tries_q[stream] <= '0;
        expired_q[stream] <= 1'b0;
      end else if (restarting[stream]) begin
        want_q[stream] <= 1'b0;
        backoff_q[stream] <= 1'b0;
        age_q[stream] <= '0;
        backoff_age_q[stream] <= '0;
        tries_q[stream] <= '0;
        expired_q[stream] <= 1'b0;
      end else begin
        // replay requests
        if (busy) want_q[stream] <= 1'b0;
        else if (nak || backoff_over || (expiry[stream] && tries_q[stream] != retry_limit_i))
          want_q[stream] <= 1'b1;
        else if (rp_load && rp_sel_q == StreamW'(stream)) want_q[stream] <= 1'b0;
        else if (!ended_any[stream]) want_q[stream] <= 1'b0;

        // BUSY backoff
        if (busy) begin
          backoff_q[stream] <= 1'b1;
          backoff_age_q[stream] <= '0;
        end else if (backoff_over) begin
          backoff_q[stream] <= 1'b0;
        end else if (backoff_q[stream] && backoff_tick_i) begin
          backoff_age_q[stream] <= backoff_age_q[stream] + 1'b1;
        end

        // retransmit timer
        if (progress || replay_over || !timing) age_q[stream] <= '0;
        else if (expiry[stream]) age_q[stream] <= '0;
        else if (rtx_tick_i) age_q[stream] <= age_q[stream] + 1'b1;

        // expiries without progress
        if (progress) tries_q[stream] <= '0;
        else if (expiry[stream] && tries_q[stream] != retry_limit_i)
          tries_q[stream] <= tries_q[stream] + 1'b1;
        if (expiry[stream] && tries_q[stream] == retry_limit_i) expired_q[stream] <= 1'b1;
      end
    end
  end

  for (genvar peer = 0; peer < NumPeers; peer++) begin : gen_expired
    assign expired_o[peer] = expired_q[2*peer] || expired_q[2*peer+1];
    assign expiry_o[peer]  = expiry[2*peer] || expiry[2*peer+1];
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_hold
    assign hold_o[stream] = want_q[stream] || backoff_q[stream] || locked[stream];
  end

  // -------------------------------------------------------------------------
  // Appends
  // -------------------------------------------------------------------------

  // The walker can return the last chained line of the stream in the same cycle; the new line
  // then starts a fresh chain.
  assign beat_stream = build_stream_q;
  assign append_to_chain = chained_q[beat_stream] &&
      !(walk_valid && walk_stream_q == beat_stream && walk_empties);
  assign alloc_valid_o = beat_valid_i;
  assign alloc_eof_o = beat_last_i;
  assign link_valid_o = beat_valid_i && beat_first_i && append_to_chain;
  assign link_line_o = tail_q[beat_stream];

  // -------------------------------------------------------------------------
  // Build tracking
  // -------------------------------------------------------------------------

  logic end_now;
  logic restart_hits_build;

  assign end_now = beat_valid_i && beat_last_i;
  assign restart_hits_build = building_q && restart_valid_i &&
      build_stream_q[StreamW-1:1] == PeerIdxW'(restart_peer_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      stale_q <= 1'b0;
      build_stream_q <= '0;
    end else begin
      // A frame of a restarting peer that was dropped before its first line leaves nothing to
      // return.
      if (end_now || start_cancel_i) begin
        building_q <= 1'b0;
        stale_q <= 1'b0;
      end else if (restart_hits_build) begin
        stale_q <= 1'b1;
      end
      if (start_valid_i) begin
        building_q <= 1'b1;
        stale_q <= 1'b0;
        build_stream_q <= start_stream_i;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stream state
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        seq_q[stream] <= '0;
        unacked_q[stream] <= '0;
        base_q[stream] <= '0;
        returnable_q[stream] <= '0;
        head_q[stream] <= '0;
        tail_q[stream] <= '0;
      end
      chained_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        logic restart;
        logic is_build;
        logic starts;
        logic ends;
        logic walks;
        logic appends;
        logic [SeqW-1:0] acked_next;
        logic [FrameCntW-1:0] acked_kept;
        logic [FrameCntW-1:0] acked_kept_more;
        logic [FrameCntW-1:0] acked_returned;
        logic [FrameCntW-1:0] acked_returned_more;
        logic [FrameCntW-1:0] ended;
        logic [FrameCntW-1:0] returned;
        logic [FrameCntW-1:0] returned_more;
        logic return_one_more;

        restart = restart_valid_i && PeerIdxW'(restart_peer_i) == PeerIdxW'(stream >> 1) &&
            int'(restart_peer_i) < NumPeers;
        is_build = building_q && build_stream_q == StreamW'(stream);
        starts = start_valid_i && start_stream_i == StreamW'(stream);
        ends = end_now && is_build;
        walks = walk_valid && walk_stream_q == StreamW'(stream);
        appends = beat_valid_i && beat_stream == StreamW'(stream);
        acked_next = base_q[stream];
        acked_kept = unacked_q[stream];
        acked_kept_more = unacked_q[stream] + 1'b1;
        acked_returned = returnable_q[stream] - FrameCntW'(returned_last[stream]);
        acked_returned_more = acked_returned + 1'b1;
        for (int unsigned cls = 0; cls < 2; cls++) begin
          if (ack_hit[cls] && ack_peer_q[stream>>1] && cls == stream % 2) begin
            acked_next = ack_next[cls];
            acked_kept = ack_kept[cls];
            acked_kept_more = ack_kept_more[cls];
            acked_returned = ack_returned[cls];
            acked_returned_more = ack_returned_more[cls];
          end
        end
        ended = unacked_q[stream] - FrameCntW'(is_build && !stale_q);

        // Sequence and frame counts. The acknowledgement, the frame start and the frame end come
        // late in the cycle, so every sum is formed without them and they only select.
        if (restart) begin
          // Frames already ended go back at once. A frame still being built carries the old
          // session and is returned when it ends.
          seq_q[stream] <= '0;
          unacked_q[stream] <= '0;
          base_q[stream] <= '0;
          returned = returnable_q[stream] + ended - FrameCntW'(returned_last[stream]);
          returned_more = returned + 1'b1;
          return_one_more = ends;
        end else begin
          if (starts) seq_q[stream] <= seq_q[stream] + 1'b1;
          unacked_q[stream] <= starts ? acked_kept_more : acked_kept;
          base_q[stream] <= acked_next;
          returned = acked_returned;
          returned_more = acked_returned_more;
          return_one_more = ends && stale_q;
        end
        // written as AND-OR so that synthesis does not fold the late bit back into the carry in
        returnable_q[stream] <= ({FrameCntW{return_one_more}} & returned_more) |
            ({FrameCntW{!return_one_more}} & returned);

        // chain
        if (appends) begin
          tail_q[stream] <= alloc_line_i;
          if (!append_to_chain) head_q[stream] <= alloc_line_i;
          else if (walks) head_q[stream] <= look_next_i;
          chained_q[stream] <= 1'b1;
        end else if (walks) begin
          head_q[stream] <= look_next_i;
          if (walk_empties) chained_q[stream] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [CountW:0] held_total;
  assign held_total = (CountW + 1)'(held_q[0]) + (CountW + 1)'(held_q[1]);

  a_held_covers_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_total >= (CountW + 1)'(NumLines) - (CountW + 1)'(free_count_i) &&
      held_total <= (CountW + 1)'(NumLines))
  else $error("hsk_tx_replay: held lines do not cover the written lines");
  a_quarter_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[0] <= CountW'(NumLines - Quarter) && held_q[1] <= CountW'(NumLines - Quarter))
  else $error("hsk_tx_replay: a class took the quarter kept for the other");
  a_rsv_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_valid_i |-> CountW'(rsv_lines_i) <= avail_o[rsv_rsp_i])
  else $error("hsk_tx_replay: reservation beyond the free lines");
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_q |-> CountW'(release_lines_q) <= held_q[release_rsp_q])
  else $error("hsk_tx_replay: release of lines not held");
  a_walk_chained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid |-> chained_q[walk_stream_q])
  else $error("hsk_tx_replay: walker on an empty chain");
  a_walk_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid |-> walk_line_q == head_q[walk_stream_q])
  else $error("hsk_tx_replay: walker line is not the head of its stream");
  a_beat_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> building_q)
  else $error("hsk_tx_replay: beat outside the frame being built");
  a_cancel_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_cancel_i |-> building_q && (stale_q || restart_hits_build) && !beat_valid_i &&
                         !start_valid_i)
  else $error("hsk_tx_replay: frame dropped that is not of a restarting peer");
  a_one_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> !building_q || end_now)
  else $error("hsk_tx_replay: frame started while another is built");
  a_no_start_on_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && restart_valid_i |-> start_stream_i[StreamW-1:1] != PeerIdxW'(restart_peer_i))
  else $error("hsk_tx_replay: frame started for a peer that restarts");
  a_replay_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_start_i |-> rp_valid_o)
  else $error("hsk_tx_replay: replay frame started while none is ready");
  a_replay_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_read_i |-> rp_active_q && (rp_in_frame_q || rp_start_i))
  else $error("hsk_tx_replay: replay line read outside a replay frame");
  a_replay_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rp_read_i && beat_valid_i))
  else $error("hsk_tx_replay: replay read and frame write in one cycle");
  a_no_new_frame_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> !locked[start_stream_i])
  else $error("hsk_tx_replay: new frame started on a stream being replayed");
  a_replay_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_start_i |-> int'(SeqW'(seq_q[rp_stream_q] - rp_seq_q - 1'b1)) <
                     int'(unacked_q[rp_stream_q]) + int'(returnable_q[rp_stream_q]))
  else $error("hsk_tx_replay: replay frame outside the sent frames");
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> int'(unacked_q[start_stream_i]) < int'(MaxFrames))
  else $error("hsk_tx_replay: frame started with the window full");
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_base_check
    a_base :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        base_q[stream] == seq_q[stream] - SeqW'(unacked_q[stream]))
    else $error("hsk_tx_replay: oldest frame number out of step with the counts");
  end
`endif

endmodule
