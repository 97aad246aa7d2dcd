// Replay pointer properties, bound into every hsk_tx_replay
module hsk_tx_replay_props
  import hsk_pkg::*;
#(
    parameter  int unsigned NumPeers   = 64,
    parameter  int unsigned SeqW       = 16,
    parameter  int unsigned NumLines   = 512,
    parameter  int unsigned FrameCntW  = 9,
    localparam int unsigned PeerIdxW   = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    localparam int unsigned StreamW    = PeerIdxW + 1,
    localparam int unsigned NumStreams = 2 * NumPeers
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start_valid_i,
    input logic    [  StreamW-1:0] start_stream_i,
    input logic                    beat_valid_i,
    input logic                    beat_last_i,
    input logic                    ack_in_valid_i,
    input ack_in_t                 ack_in_i,
    input logic                    restart_valid_i,
    input logic    [    PeerW-1:0] restart_peer_i,
    input logic    [     SeqW-1:0] seq_q          [NumStreams],
    input logic    [FrameCntW-1:0] unacked_q      [NumStreams]
);

  localparam int unsigned Window = 2 ** (SeqW - 1);
  localparam int unsigned MaxFrames = (Window < NumLines) ? Window : NumLines;
  // one bit more than the counter, so an overflow or underflow of the design shows
  localparam int unsigned OutW = FrameCntW + 1;

  // Reference of every stream: next sequence number and frames sent but not acknowledged.
  logic [   SeqW-1:0]              next_q         [NumStreams];
  logic [   OutW-1:0]              out_q          [NumStreams];
  logic                            building_q;
  logic                            build_stale_q;
  logic [StreamW-1:0]              build_stream_q;

  logic [   SeqW-1:0]              next_d         [NumStreams];
  logic [   OutW-1:0]              out_d          [NumStreams];

  logic [        1:0]              ack_used;
  logic [        1:0][StreamW-1:0] ack_stream;
  logic [        1:0][   OutW-1:0] ack_advance;

  // Acknowledgements act a cycle after rx reports them, as in the design. Every kind names the next
  // frame expected, and one that would free more than the ended frames is ignored.
  logic    ack_valid_q;
  ack_in_t ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      ack_valid_q <= ack_in_valid_i;
      ack_q       <= ack_in_i;
    end
  end

  for (genvar cls = 0; cls < 2; cls++) begin : gen_ack
    ack_kind_e            kind;
    logic      [SeqW-1:0] expected;
    logic      [SeqW-1:0] oldest;
    logic      [SeqW-1:0] advance;
    logic      [OutW-1:0] ended;
    logic                 restarting;

    assign kind = (cls == 0) ? ack_q.req_kind : ack_q.rsp_kind;
    assign expected = (cls == 0) ? SeqW'(ack_q.req_seq) : SeqW'(ack_q.rsp_seq);
    assign ack_stream[cls] = {PeerIdxW'(ack_q.peer), cls[0]};
    assign oldest = next_q[ack_stream[cls]] - SeqW'(out_q[ack_stream[cls]]);
    assign advance = expected - oldest;
    // A frame still being built for the old session is not counted.
    assign ended = out_q[ack_stream[cls]] -
        OutW'(building_q && !build_stale_q && (build_stream_q == ack_stream[cls]));
    assign restarting = restart_valid_i && (restart_peer_i == ack_q.peer);
    assign ack_advance[cls] = OutW'(advance);
    assign ack_used[cls] = ack_valid_q && (kind != AckNone) && !restarting &&
        (int'(ack_q.peer) < NumPeers) && (int'(advance) <= int'(ended));
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      next_d[s] = next_q[s];
      out_d[s]  = out_q[s];
      if (start_valid_i && (start_stream_i == StreamW'(s))) begin
        next_d[s] = next_q[s] + 1'b1;
        out_d[s]  = out_q[s] + 1'b1;
      end
      for (int cls = 0; cls < 2; cls++) begin
        if (ack_used[cls] && (ack_stream[cls] == StreamW'(s))) begin
          out_d[s] = out_d[s] - ack_advance[cls];
        end
      end
      if (restart_valid_i && (PeerIdxW'(restart_peer_i) == PeerIdxW'(s >> 1)) &&
          (int'(restart_peer_i) < NumPeers)) begin
        next_d[s] = '0;
        out_d[s]  = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        next_q[s] <= '0;
        out_q[s]  <= '0;
      end
      building_q     <= 1'b0;
      build_stale_q  <= 1'b0;
      build_stream_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        next_q[s] <= next_d[s];
        out_q[s]  <= out_d[s];
      end
      if (beat_valid_i && beat_last_i) begin
        building_q <= 1'b0;
      end
      // A restart leaves the frame being built to the old session.
      if (building_q && restart_valid_i &&
          (PeerIdxW'(restart_peer_i) == build_stream_q[StreamW-1:1])) begin
        build_stale_q <= 1'b1;
      end
      if (start_valid_i) begin
        building_q     <= 1'b1;
        build_stale_q  <= 1'b0;
        build_stream_q <= start_stream_i;
      end
    end
  end

`ifdef FORMAL

  for (genvar s = 0; s < NumStreams; s++) begin : gen_check
    always_comb begin
      if (rst_ni) begin
        // Next sequence number and oldest unacknowledged frame
        assert (seq_q[s] == next_q[s]);
        assert (OutW'(unacked_q[s]) == out_q[s]);

        // Never more than the window outstanding
        assert (out_q[s] <= OutW'(MaxFrames));

        // The frame being built is never acknowledged
        if (building_q && !build_stale_q && (build_stream_q == StreamW'(s))) begin
          assert (out_q[s] != '0);
        end
      end
    end
  end

`else

  for (genvar s = 0; s < NumStreams; s++) begin : gen_check
    a_next_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) seq_q[s] == next_q[s]);
    a_outstanding_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) OutW'(unacked_q[s]) == out_q[s]);
    a_within_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[s] <= OutW'(MaxFrames));
    a_building_unacked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        building_q && !build_stale_q && build_stream_q == StreamW'(s) |-> out_q[s] != '0);
  end

`endif

endmodule
