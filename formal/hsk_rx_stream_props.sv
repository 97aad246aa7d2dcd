// Sequence acceptance properties, bound into every hsk_rx_stream
module hsk_rx_stream_props #(
    parameter  int unsigned NumPeers = 64,
    parameter  int unsigned SeqW     = 16,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [PeerIdxW-1:0]               check_peer_i,
    input logic                              check_rsp_i,
    input logic [    SeqW-1:0]               check_seq_i,
    input logic                              check_take_o,
    input logic [         1:0]               end_valid_i,
    input logic [         1:0][PeerIdxW-1:0] end_peer_i,
    input logic [         1:0][    SeqW-1:0] end_seq_i,
    input logic [         1:0]               end_intact_i,
    input logic [         1:0]               end_refused_i,
    input logic [NumPeers-1:0]               reset_i,
    input logic [PeerIdxW-1:0]               ack_peer_i,
    input logic [    SeqW-1:0]               ack_req_seq_o,
    input logic [    SeqW-1:0]               ack_rsp_seq_o
);

  // We watch the two streams of the peer that tx asks about. A step of a stream is checked when
  // the same peer was watched in the cycle before.
  logic [1:0][SeqW-1:0] watched;

  assign watched[0] = ack_req_seq_o;
  assign watched[1] = ack_rsp_seq_o;

  // Previous cycle
  logic                          valid_q;
  logic [PeerIdxW-1:0]           peer_q;
  logic [         1:0][SeqW-1:0] watched_q;
  logic                          reset_q;
  logic [         1:0]           end_here_q;
  logic [         1:0][SeqW-1:0] end_seq_q;
  logic [         1:0]           end_good_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      peer_q     <= '0;
      watched_q  <= '0;
      reset_q    <= 1'b0;
      end_here_q <= '0;
      end_seq_q  <= '0;
      end_good_q <= '0;
    end else begin
      valid_q   <= 1'b1;
      peer_q    <= ack_peer_i;
      watched_q <= watched;
      reset_q   <= reset_i[ack_peer_i];
      for (int c = 0; c < 2; c++) begin
        end_here_q[c] <= end_valid_i[c] && (end_peer_i[c] == ack_peer_i);
        end_seq_q[c]  <= end_seq_i[c];
        end_good_q[c] <= end_intact_i[c] && !end_refused_i[c];
      end
    end
  end

  logic            same_peer;
  logic [     1:0] accepting;
  logic [     1:0] moved;
  logic [     1:0] stepped;
  logic [SeqW-1:0] check_expected;

  assign same_peer = valid_q && (peer_q == ack_peer_i);

  for (genvar c = 0; c < 2; c++) begin : gen_class
    assign accepting[c] = end_here_q[c] && end_good_q[c] && (end_seq_q[c] == watched_q[c]);
    assign moved[c] = watched[c] != watched_q[c];
    assign stepped[c] = watched[c] == watched_q[c] + 1'b1;
  end

  // What a frame starting now must match: the end of this cycle counts, and a reset wins.
  always_comb begin
    check_expected = watched[check_rsp_i];
    if (end_valid_i[check_rsp_i] && (end_peer_i[check_rsp_i] == check_peer_i) &&
        end_intact_i[check_rsp_i] && !end_refused_i[check_rsp_i] &&
        (end_seq_i[check_rsp_i] == check_expected)) begin
      check_expected = check_expected + 1'b1;
    end
    if (reset_i[check_peer_i]) begin
      check_expected = '0;
    end
  end

`ifdef FORMAL

  for (genvar c = 0; c < 2; c++) begin : gen_check
    always_comb begin
      if (rst_ni && same_peer) begin
        // Taken only at the expected number
        if (moved[c]) begin
          assert (reset_q || accepting[c]);
        end

        // One step per accepted frame
        if (!reset_q && accepting[c]) begin
          assert (stepped[c]);
        end
        if (reset_q) begin
          assert (watched[c] == '0);
        end

        // Duplicates and gaps dropped
        if (!reset_q && end_here_q[c] && (end_seq_q[c] != watched_q[c])) begin
          assert (!moved[c]);
        end
      end
    end
  end

  // Start check sees the same-cycle end
  always_comb begin
    if (rst_ni && (check_peer_i == ack_peer_i)) begin
      assert (check_take_o == (check_seq_i == check_expected));
    end
  end

`else

  for (genvar c = 0; c < 2; c++) begin : gen_check
    a_taken_at_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        same_peer && moved[c] |-> reset_q || accepting[c]);
    a_one_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        same_peer && !reset_q && accepting[c] |-> stepped[c]);
    a_reset_to_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        same_peer && reset_q |-> watched[c] == '0);
    a_duplicate_or_gap_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        same_peer && !reset_q && end_here_q[c] && end_seq_q[c] != watched_q[c] |-> !moved[c]);
  end

  a_check_sees_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_peer_i == ack_peer_i |-> check_take_o == (check_seq_i == check_expected));

`endif

endmodule
