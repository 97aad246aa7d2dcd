// Acknowledgement, NAK and BUSY properties of the receive streams, bound into hsk_rx_stream
module hsk_rx_stream_ack_props #(
    parameter  int unsigned NumPeers = 2,
    parameter  int unsigned SeqW     = 3,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    // expected number, kind, pending, NAK sent, BUSY held
    localparam int unsigned StreamW  = SeqW + 5
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic [PeerIdxW-1:0]                            check_peer_i,
    input logic                                           check_rsp_i,
    input logic [    SeqW-1:0]                            check_seq_i,
    input logic                                           check_take_o,
    input logic [         1:0]                            end_valid_i,
    input logic [         1:0][PeerIdxW-1:0]              end_peer_i,
    input logic [         1:0][    SeqW-1:0]              end_seq_i,
    input logic [         1:0]                            end_intact_i,
    input logic [         1:0]                            end_refused_i,
    input logic [NumPeers-1:0]                            reset_i,
    input logic [NumPeers-1:0][         1:0][StreamW-1:0] stream_i
);

  localparam logic [1:0] KindAck = 2'd1;
  localparam logic [1:0] KindNak = 2'd2;
  localparam logic [1:0] KindBusy = 2'd3;

  // Stream fields, in the order of the stream record
  logic [NumPeers-1:0][1:0][SeqW-1:0] expected;
  logic [NumPeers-1:0][1:0][1:0] kind;
  logic [NumPeers-1:0][1:0] busy_hold;

  always_comb begin
    for (int p = 0; p < NumPeers; p++) begin
      for (int c = 0; c < 2; c++) begin
        expected[p][c] = stream_i[p][c][StreamW-1-:SeqW];
        kind[p][c] = stream_i[p][c][4:3];
        busy_hold[p][c] = stream_i[p][c][0];
      end
    end
  end

  // Previous cycle
  logic past_valid_q;
  logic [NumPeers-1:0][1:0][SeqW-1:0] expected_q;
  logic [NumPeers-1:0][1:0][1:0] kind_q;
  logic [NumPeers-1:0][1:0] accept_q;
  logic [NumPeers-1:0][1:0] touched_q;
  logic [NumPeers-1:0][1:0] take_q;
  logic [NumPeers-1:0] reset_q;
  logic check_take_q;
  logic check_known_q;
  logic [PeerIdxW-1:0] check_peer_q;
  logic check_rsp_q;
  logic [SeqW-1:0] check_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    expected_q <= expected;
    kind_q <= kind;
    reset_q <= reset_i;
    check_take_q <= check_take_o;
    check_peer_q <= check_peer_i;
    check_rsp_q <= check_rsp_i;
    check_seq_q <= check_seq_i;
    for (int p = 0; p < NumPeers; p++) begin
      for (int c = 0; c < 2; c++) begin
        touched_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p));
        take_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p)) && end_intact_i[c] &&
            (end_seq_i[c] == expected[p][c]);
        accept_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p)) && end_intact_i[c] &&
            !end_refused_i[c] && (end_seq_i[c] == expected[p][c]);
      end
    end
  end

`ifndef FORMAL
  // rx feeds the check from a beat register that is unknown until the first frame
  always_ff @(posedge clk_i) begin
    check_known_q <= !$isunknown({check_peer_i, check_rsp_i, check_seq_i, check_take_o});
  end
`else
  assign check_known_q = 1'b1;
`endif

  // What the stream has said since its last frame taken, kept apart from its own flags
  logic [NumPeers-1:0][1:0] naked_q;
  logic [NumPeers-1:0][1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      naked_q <= '0;
      held_q  <= '0;
    end else begin
      for (int p = 0; p < NumPeers; p++) begin
        for (int c = 0; c < 2; c++) begin
          if (past_valid_q && kind[p][c] == KindNak && kind_q[p][c] != KindNak) begin
            naked_q[p][c] <= 1'b1;
          end
          if (past_valid_q && kind[p][c] == KindBusy && kind_q[p][c] != KindBusy) begin
            held_q[p][c] <= 1'b1;
          end
          if (take_q[p][c] || reset_q[p]) begin
            naked_q[p][c] <= 1'b0;
            held_q[p][c]  <= (kind[p][c] == KindBusy) && !reset_q[p];
          end
        end
      end
    end
  end

  // Per-stream verdicts of this cycle, a zero bit for a failing stream
  logic [NumPeers-1:0][1:0] step_ok;
  logic [NumPeers-1:0][1:0] nak_ok;
  logic [NumPeers-1:0][1:0] busy_ok;
  logic [NumPeers-1:0][1:0] kind_ok;
  logic check_ok;

  always_comb begin
    for (int p = 0; p < NumPeers; p++) begin
      for (int c = 0; c < 2; c++) begin
        // the expected value moves by exactly one accepted frame, or to zero on a reset
        if (reset_q[p]) step_ok[p][c] = expected[p][c] == '0;
        else if (accept_q[p][c]) step_ok[p][c] = expected[p][c] == expected_q[p][c] + 1'b1;
        else step_ok[p][c] = expected[p][c] == expected_q[p][c];

        // a NAK is raised only by a frame end, once until a frame is taken, and never after a BUSY
        // until the refused frame comes again
        nak_ok[p][c] = 1'b1;
        if (!reset_q[p] && kind[p][c] == KindNak && kind_q[p][c] != KindNak) begin
          nak_ok[p][c] = touched_q[p][c] && !take_q[p][c] && !naked_q[p][c] && !held_q[p][c];
        end

        // BUSY is only presented while it is held
        busy_ok[p][c] = kind[p][c] != KindBusy || busy_hold[p][c];
        kind_ok[p][c] = kind[p][c] != 2'd0;
      end
    end

    // the check saw the state that the same cycle's frame end left behind
    if (!reset_q[check_peer_q]) begin
      check_ok = check_take_q == (check_seq_q == expected[check_peer_q][check_rsp_q]);
    end else begin
      check_ok = check_take_q == (check_seq_q == '0);
    end
  end

`ifdef FORMAL

  always_comb begin
    if (rst_ni && past_valid_q) begin
      for (int p = 0; p < NumPeers; p++) begin
        for (int c = 0; c < 2; c++) begin
          assert (step_ok[p][c]);
          assert (nak_ok[p][c]);
          assert (busy_ok[p][c]);
          assert (kind_ok[p][c]);
        end
      end
      assert (check_ok);

      // Reachability
      cover (kind[0][0] == KindBusy);
      cover (kind[NumPeers-1][1] == KindNak);
      cover (accept_q[0][0] && !reset_q[0] && expected[0][0] == '0);
      cover (kind_q[0][0] == KindBusy && take_q[0][0] && !reset_q[0] && kind[0][0] == KindAck);
    end
  end

`else

  a_expected_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> step_ok == '1)
  else $error("hsk_rx_stream: expected moved without an accepted frame (%h)", $sampled(step_ok));

  a_nak_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> nak_ok == '1)
  else $error("hsk_rx_stream: NAK without a gap, twice or under BUSY (%h)", $sampled(nak_ok));

  a_busy_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> busy_ok == '1)
  else $error("hsk_rx_stream: BUSY presented while not held (%h)", $sampled(busy_ok));

  a_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> kind_ok == '1)
  else $error("hsk_rx_stream: acknowledgement kind none (%h)", $sampled(kind_ok));

  a_check_sees_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && check_known_q |-> check_ok)
  else $error("hsk_rx_stream: check of peer %0d missed its frame end", $sampled(check_peer_q));

`endif

endmodule
