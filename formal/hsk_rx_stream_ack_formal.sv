// Proof harness for the receive streams at two peers and 3-bit sequence numbers
module hsk_rx_stream_ack_formal #(
    parameter int unsigned NumPeers = 2,
    parameter int unsigned SeqW = 3,
    localparam int unsigned PeerIdxW = (NumPeers > 1) ? $clog2(NumPeers) : 1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                [PeerIdxW-1:0] check_peer_i,
    input logic                               check_rsp_i,
    input logic                [    SeqW-1:0] check_seq_i,
    input logic                [         1:0] end_valid_i,
    input logic                [1:0][PeerIdxW-1:0] end_peer_i,
    input logic                [1:0][SeqW-1:0] end_seq_i,
    input logic                [         1:0] end_intact_i,
    input logic                [         1:0] end_refused_i,
    input logic                [NumPeers-1:0] reset_i,
    input logic                [PeerIdxW-1:0] ack_peer_i,
    input logic                               ack_sent_valid_i,
    input logic                [PeerIdxW-1:0] ack_sent_peer_i
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  logic check_take;
  hsk_pkg::ack_kind_e ack_req_kind;
  logic [SeqW-1:0] ack_req_seq;
  hsk_pkg::ack_kind_e ack_rsp_kind;
  logic [SeqW-1:0] ack_rsp_seq;
  logic [NumPeers-1:0] pending;

  hsk_rx_stream #(
      .NumPeers(NumPeers),
      .SeqW(SeqW)
  ) u_stream (
      .clk_i,
      .rst_ni,
      .check_peer_i,
      .check_rsp_i,
      .check_seq_i,
      .check_take_o(check_take),
      .end_valid_i,
      .end_peer_i,
      .end_seq_i,
      .end_intact_i,
      .end_refused_i,
      .reset_i,
      .ack_peer_i,
      .ack_req_kind_o(ack_req_kind),
      .ack_req_seq_o(ack_req_seq),
      .ack_rsp_kind_o(ack_rsp_kind),
      .ack_rsp_seq_o(ack_rsp_seq),
      .pending_o(pending),
      .ack_sent_valid_i,
      .ack_sent_peer_i
  );

endmodule
