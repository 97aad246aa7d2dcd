// Properties of the receive stream state, bound into hsk_rx_stream
module hsk_rx_stream_ack_props #(
    parameter int unsigned NumPeers = 2,
    parameter int unsigned SeqW = 3,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                [PeerIdxW-1:0] check_peer_i,
    input logic                               check_rsp_i,
    input logic                [    SeqW-1:0] check_seq_i,
    input logic                               check_take_o,
    input logic                [         1:0] end_valid_i,
    input logic                [1:0][PeerIdxW-1:0] end_peer_i,
    input logic                [1:0][SeqW-1:0] end_seq_i,
    input logic                [         1:0] end_intact_i,
    input logic                [         1:0] end_refused_i,
    input logic                [NumPeers-1:0] reset_i,
    input logic                               ack_sent_valid_i,
    input logic                [PeerIdxW-1:0] ack_sent_peer_i,
    input logic [NumPeers-1:0][1:0][SeqW-1:0] expected_i,
    input logic [NumPeers-1:0][1:0][1:0] kind_i,
    input logic [NumPeers-1:0][1:0] pending_i,
    input logic [NumPeers-1:0][1:0] nak_sent_i,
    input logic [NumPeers-1:0][1:0] busy_hold_i
);

  localparam logic [1:0] KindAck = 2'd1;
  localparam logic [1:0] KindNak = 2'd2;
  localparam logic [1:0] KindBusy = 2'd3;

  logic past_valid_q;
  logic [NumPeers-1:0][1:0][SeqW-1:0] expected_q;
  logic [NumPeers-1:0][1:0][1:0] kind_q;
  logic [NumPeers-1:0][1:0] nak_sent_q;
  logic [NumPeers-1:0][1:0] busy_hold_q;
  logic [NumPeers-1:0][1:0] accept_q;
  logic [NumPeers-1:0][1:0] touched_q;
  logic [NumPeers-1:0][1:0] take_q;
  logic [NumPeers-1:0][1:0] naked_q;
  logic [NumPeers-1:0][1:0] held_q;
  logic [NumPeers-1:0] reset_q;
  logic check_take_q;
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
    expected_q <= expected_i;
    kind_q <= kind_i;
    nak_sent_q <= nak_sent_i;
    busy_hold_q <= busy_hold_i;
    reset_q <= reset_i;
    check_take_q <= check_take_o;
    check_peer_q <= check_peer_i;
    check_rsp_q <= check_rsp_i;
    check_seq_q <= check_seq_i;
    for (int p = 0; p < NumPeers; p++) begin
      for (int c = 0; c < 2; c++) begin
        touched_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p));
        take_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p)) && end_intact_i[c] &&
            (end_seq_i[c] == expected_i[p][c]);
        accept_q[p][c] <= end_valid_i[c] && (end_peer_i[c] == PeerIdxW'(p)) && end_intact_i[c] &&
            !end_refused_i[c] && (end_seq_i[c] == expected_i[p][c]);
      end
    end
  end

  // independent record of what the stream has said since its last frame taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      naked_q <= '0;
      held_q  <= '0;
    end else begin
      for (int p = 0; p < NumPeers; p++) begin
        for (int c = 0; c < 2; c++) begin
          if (past_valid_q && kind_i[p][c] == KindNak && kind_q[p][c] != KindNak) naked_q[p][c] <= 1'b1;
          if (past_valid_q && kind_i[p][c] == KindBusy && kind_q[p][c] != KindBusy) held_q[p][c] <= 1'b1;
          if (take_q[p][c] || reset_q[p]) begin
            naked_q[p][c] <= 1'b0;
            held_q[p][c] <= (kind_i[p][c] == KindBusy) && !reset_q[p];
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      for (int p = 0; p < NumPeers; p++) begin
        for (int c = 0; c < 2; c++) begin
          // the expected value moves by exactly one accepted frame, or to zero on a reset
          if (reset_q[p]) begin
            assert (expected_i[p][c] == '0);
          end else if (accept_q[p][c]) begin
            assert (expected_i[p][c] == expected_q[p][c] + 1'b1);
          end else begin
            assert (expected_i[p][c] == expected_q[p][c]);
          end
          // a NAK is raised only by a frame end, once until a frame is taken, and never after a
          // BUSY until the refused frame comes again
          if (!reset_q[p] && kind_i[p][c] == KindNak && kind_q[p][c] != KindNak) begin
            assert (touched_q[p][c] && !take_q[p][c] && !naked_q[p][c] && !held_q[p][c]);
          end
          // BUSY is only presented while it is held
          if (kind_i[p][c] == KindBusy) assert (busy_hold_i[p][c]);
          assert (kind_i[p][c] != 2'd0);
        end
      end
      // the interesting states are reachable
      cover (kind_i[0][0] == KindBusy);
      cover (kind_i[1][1] == KindNak);
      cover (accept_q[0][0] && !reset_q[0] && expected_i[0][0] == '0);
      cover (kind_q[0][0] == KindBusy && take_q[0][0] && !reset_q[0] && kind_i[0][0] == KindAck);
      // the check saw the state that the same cycle's frame end left behind
      if (!reset_q[check_peer_q]) begin
        assert (check_take_q == (check_seq_q == expected_i[check_peer_q][check_rsp_q]));
      end else begin
        assert (check_take_q == (check_seq_q == '0));
      end
    end
  end

endmodule
