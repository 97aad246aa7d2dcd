// Proof harness for the receive streams at two peers and 3-bit sequence numbers
module hsk_rx_stream_formal #(
    parameter  int unsigned NumPeers = 2,
    parameter  int unsigned SeqW     = 3,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1,
    // frame numbers two bits wider than the sequence number
    localparam int unsigned IdW      = SeqW + 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [PeerIdxW-1:0]               check_peer_i,
    input logic                              check_rsp_i,
    input logic [    SeqW-1:0]               check_seq_i,
    input logic [         1:0]               end_valid_i,
    input logic [         1:0][PeerIdxW-1:0] end_peer_i,
    input logic [         1:0][    SeqW-1:0] end_seq_i,
    input logic [         1:0][     IdW-1:0] end_id_i,
    input logic [         1:0]               end_intact_i,
    input logic [         1:0]               end_refused_i,
    input logic [NumPeers-1:0]               reset_i,
    input logic [         1:0]               send_i,
    input logic                              ack_sent_valid_i,
    input logic [PeerIdxW-1:0]               ack_sent_peer_i
);

  // A go-back-N sender never has more than half the sequence space unacknowledged.
  localparam int unsigned Window = 2 ** (SeqW - 1);

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // The peer whose streams we follow, chosen once by the solver
  logic [PeerIdxW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_comb begin
    assume (int'(watch_q) < NumPeers);
  end

  logic [1:0][SeqW-1:0] ack_seq;
  logic                 check_take;

  hsk_rx_stream #(
      .NumPeers(NumPeers),
      .SeqW    (SeqW)
  ) u_stream (
      .clk_i,
      .rst_ni,
      .check_peer_i,
      .check_rsp_i,
      .check_seq_i,
      .check_take_o  (check_take),
      .end_valid_i,
      .end_peer_i,
      .end_seq_i,
      .end_intact_i,
      .end_refused_i,
      .reset_i,
      .ack_peer_i    (watch_q),
      .ack_req_kind_o(),
      .ack_req_seq_o (ack_seq[0]),
      .ack_rsp_kind_o(),
      .ack_rsp_seq_o (ack_seq[1]),
      .pending_o     (),
      .ack_sent_valid_i,
      .ack_sent_peer_i
  );

  // Sender of each followed stream. Frame numbers are counted wider than the wire sequence, and a
  // frame that ends carries one of the last Window frame numbers sent in the current session.
  logic [1:0][IdW-1:0] next_id_q;
  logic [1:0][IdW-1:0] sent_q;
  logic [1:0][IdW-1:0] delivered_q;
  logic [1:0]          watched_end;
  logic [1:0][IdW-1:0] distance;

  for (genvar c = 0; c < 2; c++) begin : gen_env
    assign watched_end[c] = end_valid_i[c] && (end_peer_i[c] == watch_q);
    assign distance[c] = next_id_q[c] - end_id_i[c];

    always_comb begin
      if (rst_ni && send_i[c]) begin
        assume (next_id_q[c] - delivered_q[c] < IdW'(Window));
      end
      if (rst_ni && watched_end[c]) begin
        assume (end_seq_i[c] == end_id_i[c][SeqW-1:0]);
        assume (distance[c] >= IdW'(1) && distance[c] <= IdW'(Window) && distance[c] <= sent_q[c]);
      end
    end
  end

  // Acceptances seen at the followed peer
  logic [1:0][SeqW-1:0] ack_seq_q;
  logic [1:0][ IdW-1:0] end_id_q;
  logic [1:0]           watched_end_q;
  logic                 reset_q;
  logic                 out_of_reset_q;
  logic [1:0]           accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_seq_q      <= '0;
      end_id_q       <= '0;
      watched_end_q  <= '0;
      reset_q        <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      ack_seq_q      <= ack_seq;
      end_id_q       <= end_id_i;
      watched_end_q  <= watched_end;
      reset_q        <= reset_i[watch_q];
      out_of_reset_q <= 1'b1;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : gen_accepted
    assign accepted[c] = out_of_reset_q && !reset_q && (ack_seq[c] != ack_seq_q[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q   <= '0;
      sent_q      <= '0;
      delivered_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (reset_i[watch_q]) begin
          next_id_q[c]   <= '0;
          sent_q[c]      <= '0;
          delivered_q[c] <= '0;
        end else begin
          if (send_i[c]) begin
            next_id_q[c] <= next_id_q[c] + 1'b1;
            if (sent_q[c] != IdW'(Window)) sent_q[c] <= sent_q[c] + 1'b1;
          end
          if (accepted[c]) begin
            delivered_q[c] <= delivered_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // No frame accepted twice: the frame taken is always the next one the sender numbered, and never
  // one that was not sent.
  for (genvar c = 0; c < 2; c++) begin : gen_once
    always_comb begin
      if (rst_ni && accepted[c]) begin
        assert (watched_end_q[c] && end_id_q[c] == delivered_q[c]);
      end
      if (rst_ni) begin
        assert (next_id_q[c] - delivered_q[c] <= IdW'(Window));
      end
    end
  end

  // Reachability
  for (genvar c = 0; c < 2; c++) begin : gen_cover
    always_comb begin
      if (rst_ni) begin
        cover (accepted[c] && end_id_q[c] == IdW'(2 ** SeqW + 1));
        cover (watched_end[c] && end_intact_i[c] && !end_refused_i[c] &&
               end_id_i[c] + 1'b1 == delivered_q[c]);
        cover (check_take && check_peer_i == watch_q && check_rsp_i == c[0] &&
               watched_end[c] && check_seq_i == ack_seq[c] + 1'b1);
      end
    end
  end

endmodule
