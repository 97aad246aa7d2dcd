// Replay control: sequence numbers, per-stream frame chains, acknowledgements and line accounting.
//
// Each (peer, class) stream keeps its next sequence number, the frames sent but not acknowledged,
// and the frames acknowledged whose lines are still to be returned. A stream's lines form one
// chain from its oldest unreturned frame to the frame being built. A cumulative acknowledgement
// moves frames from unacknowledged to returnable, and a walker hands their lines back one a cycle.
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

  // per-stream state
  logic [SeqW-1:0] seq_q[NumStreams];
  logic [FrameCntW-1:0] unacked_q[NumStreams];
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

  // walker
  logic [StreamW-1:0] walk_stream_q;
  logic walk_valid;
  logic [LineW-1:0] walk_line;
  logic walk_empties;
  logic walk_eof;
  logic walk_rsp;
  logic [NumStreams-1:0] returnable_any;
  logic [StreamW-1:0] walk_pick;

  // acknowledgement decode
  logic [1:0] ack_hit;
  logic [1:0][StreamW-1:0] ack_stream;
  logic [1:0][FrameCntW-1:0] ack_count;

  // appends, always to the stream being built
  logic append_to_chain;
  logic [StreamW-1:0] beat_stream;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < 2; cls++) begin
        held_q[cls] <= held_q[cls]
            + ((rsv_valid_i && rsv_rsp_i == cls[0]) ? CountW'(rsv_lines_i) : '0)
            - ((release_valid_i && release_rsp_i == cls[0]) ? CountW'(release_lines_i) : '0)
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

  // Every ack kind names the next frame the peer expects, so all three free the frames below it.
  for (genvar cls = 0; cls < 2; cls++) begin : gen_ack
    ack_kind_e kind;
    logic [SeqW-1:0] next_expected;
    logic [SeqW-1:0] base;
    logic [SeqW-1:0] advance;
    logic [FrameCntW-1:0] ended;
    logic restarting;

    assign kind = (cls == 0) ? ack_in_i.req_kind : ack_in_i.rsp_kind;
    assign next_expected = (cls == 0) ? SeqW'(ack_in_i.req_seq) : SeqW'(ack_in_i.rsp_seq);
    assign ack_stream[cls] = stream_of(ack_in_i.peer, cls[0]);
    assign base = seq_q[ack_stream[cls]] - SeqW'(unacked_q[ack_stream[cls]]);
    assign advance = next_expected - base;
    assign ended = unacked_q[ack_stream[cls]] -
        FrameCntW'(building_q && build_stream_q == ack_stream[cls]);
    assign restarting = restart_valid_i && restart_peer_i == ack_in_i.peer;
    assign ack_hit[cls] = ack_in_valid_i && kind != AckNone && !restarting &&
        int'(ack_in_i.peer) < NumPeers && advance != '0 && int'(advance) <= int'(ended);
    assign ack_count[cls] = FrameCntW'(advance);
  end

  // -------------------------------------------------------------------------
  // Walker
  // -------------------------------------------------------------------------

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_returnable
    assign returnable_any[stream] = returnable_q[stream] != '0;
  end

  // round robin after the stream walked last, as two lowest-set-bit picks
  always_comb begin
    logic [NumStreams-1:0] upper;
    logic [NumStreams-1:0] lowest;
    upper = returnable_any & (({NumStreams{1'b1}} << walk_stream_q) << 1);
    if (upper != '0) lowest = upper & (~upper + 1'b1);
    else lowest = returnable_any & (~returnable_any + 1'b1);
    walk_pick = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (lowest[stream]) walk_pick = walk_pick | StreamW'(stream);
    end
  end

  assign walk_valid = returnable_q[walk_stream_q] != '0;
  assign walk_line = head_q[walk_stream_q];
  assign walk_empties = walk_line == tail_q[walk_stream_q];
  assign walk_eof = look_eof_i;
  assign walk_rsp = walk_stream_q[0];
  assign look_line_o = walk_line;
  assign free_valid_o = walk_valid;
  assign free_line_o = walk_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_stream_q <= '0;
    end else if (!walk_valid) begin
      walk_stream_q <= walk_pick;
    end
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
      if (end_now) begin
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
        logic [FrameCntW-1:0] acked;
        logic [FrameCntW-1:0] ended;

        restart = restart_valid_i && PeerIdxW'(restart_peer_i) == PeerIdxW'(stream >> 1) &&
            int'(restart_peer_i) < NumPeers;
        is_build = building_q && build_stream_q == StreamW'(stream);
        starts = start_valid_i && start_stream_i == StreamW'(stream);
        ends = end_now && is_build;
        walks = walk_valid && walk_stream_q == StreamW'(stream);
        appends = beat_valid_i && beat_stream == StreamW'(stream);
        acked = '0;
        for (int unsigned cls = 0; cls < 2; cls++) begin
          if (ack_hit[cls] && ack_stream[cls] == StreamW'(stream)) acked = ack_count[cls];
        end
        ended = unacked_q[stream] - FrameCntW'(is_build);

        // sequence and frame counts
        if (restart) begin
          // Frames already ended go back at once. A frame still being built carries the old
          // session and is returned when it ends.
          seq_q[stream] <= '0;
          unacked_q[stream] <= '0;
          returnable_q[stream] <= returnable_q[stream] + ended + FrameCntW'(ends)
              - FrameCntW'(walks && walk_eof);
        end else begin
          if (starts) seq_q[stream] <= seq_q[stream] + 1'b1;
          unacked_q[stream] <= unacked_q[stream] - acked + FrameCntW'(starts);
          returnable_q[stream] <= returnable_q[stream] + acked
              + FrameCntW'(ends && stale_q) - FrameCntW'(walks && walk_eof);
        end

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
      release_valid_i |-> CountW'(release_lines_i) <= held_q[release_rsp_i])
  else $error("hsk_tx_replay: release of lines not held");
  a_walk_chained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid |-> chained_q[walk_stream_q])
  else $error("hsk_tx_replay: walker on an empty chain");
  a_beat_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> building_q)
  else $error("hsk_tx_replay: beat outside the frame being built");
  a_one_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> !building_q || end_now)
  else $error("hsk_tx_replay: frame started while another is built");
  a_no_start_on_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && restart_valid_i |-> start_stream_i[StreamW-1:1] != PeerIdxW'(restart_peer_i))
  else $error("hsk_tx_replay: frame started for a peer that restarts");
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> int'(unacked_q[start_stream_i]) < int'(MaxFrames))
  else $error("hsk_tx_replay: frame started with the window full");
`endif

endmodule
