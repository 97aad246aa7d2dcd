// Abandonment sweep of complete.
// A tag counts as sent when tx takes its grant in the stream that ingress stamped on it. Every
// abandonment starts a full pass that visits one read tag and one write tag a cycle, and ends a
// visited tag that still awaits, was sent, and whose stamp is no longer its peer's generation.
// The decision is registered and applied by the tag tables a cycle later.
module hsk_complete_sweep
  import hsk_pkg::*;
#(
    parameter int unsigned NumRd = MaxRdTags,
    parameter int unsigned NumWr = MaxWrTags
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // allocations clear the sent bit
    input  logic                       rd_alloc_valid_i,
    input  logic        [  RdTagW-1:0] rd_alloc_tag_i,
    input  logic                       at_alloc_valid_i,
    input  logic        [  RdTagW-1:0] at_alloc_tag_i,
    input  logic                       wr_alloc_valid_i,
    input  logic        [  WrTagW-1:0] wr_alloc_tag_i,
    // grants
    input  logic                       grant_rd_i,
    input  logic        [  RdTagW-1:0] grant_rtag_i,
    input  logic                       grant_wr_i,
    input  logic        [  WrTagW-1:0] grant_wtag_i,
    input  logic                       grant_is_wr_i,
    input  stream_gen_t                grant_gen_i,
    // tag rows
    input  logic        [   NumRd-1:0] rd_await_i,
    input  logic        [   PeerW-1:0] rd_peer_i         [NumRd],
    input  stream_gen_t                rd_stream_i       [NumRd],
    input  logic        [   NumWr-1:0] wr_await_i,
    input  logic        [   PeerW-1:0] wr_peer_i         [NumWr],
    input  stream_gen_t                wr_stream_i       [NumWr],
    // abandoned send streams
    input  logic                       abandon_valid_i,
    input  stream_gen_t [MaxPeers-1:0] stream_gen_i,
    // tags to end
    output logic                       rd_abandon_valid_o,
    output logic        [  RdTagW-1:0] rd_abandon_tag_o,
    output logic                       wr_abandon_valid_o,
    output logic        [  WrTagW-1:0] wr_abandon_tag_o
);

  logic [NumRd-1:0] rd_sent_q;
  logic [NumWr-1:0] wr_sent_q;
  logic grant_in_stream;
  logic [RdTagW:0] sweep_left_q;
  logic [RdTagW-1:0] sweep_tag_q;
  logic [WrTagW-1:0] sweep_wtag;
  logic rd_abandon;
  logic wr_abandon;
  logic rd_abandon_q;
  logic wr_abandon_q;
  logic [RdTagW-1:0] rd_abandon_tag_q;
  logic [WrTagW-1:0] wr_abandon_tag_q;

  // Sent bits
  // A tag granted from an old stream is ended by tx itself, so its sent bit stays clear. The
  // grant comes with the generation its peer had in the cycle tx took it.
  assign grant_in_stream = grant_is_wr_i ?
      (wr_stream_i[grant_wtag_i] == grant_gen_i) : (rd_stream_i[grant_rtag_i] == grant_gen_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sent_q <= '0;
      wr_sent_q <= '0;
    end else begin
      if (rd_alloc_valid_i) rd_sent_q[rd_alloc_tag_i] <= 1'b0;
      if (at_alloc_valid_i) rd_sent_q[at_alloc_tag_i] <= 1'b0;
      if (wr_alloc_valid_i) wr_sent_q[wr_alloc_tag_i] <= 1'b0;
      if (grant_rd_i) rd_sent_q[grant_rtag_i] <= grant_in_stream;
      if (grant_wr_i) wr_sent_q[grant_wtag_i] <= grant_in_stream;
    end
  end

  // Sweep
  // An abandonment restarts the count from wherever the sweep stands, and a pass takes 256
  // cycles. The write tags use the low bits of the read tag number.
  assign sweep_wtag = WrTagW'(sweep_tag_q);
  assign rd_abandon = (sweep_left_q != '0) && rd_await_i[sweep_tag_q] && rd_sent_q[sweep_tag_q] &&
      (rd_stream_i[sweep_tag_q] != stream_gen_i[rd_peer_i[sweep_tag_q]]);
  assign wr_abandon = (sweep_left_q != '0) && wr_await_i[sweep_wtag] && wr_sent_q[sweep_wtag] &&
      (wr_stream_i[sweep_wtag] != stream_gen_i[wr_peer_i[sweep_wtag]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_left_q <= '0;
      sweep_tag_q <= '0;
      rd_abandon_q <= 1'b0;
      wr_abandon_q <= 1'b0;
      rd_abandon_tag_q <= '0;
      wr_abandon_tag_q <= '0;
    end else begin
      if (abandon_valid_i) sweep_left_q <= (RdTagW + 1)'(NumRd);
      else if (sweep_left_q != '0) sweep_left_q <= sweep_left_q - 1'b1;
      if (sweep_left_q != '0)
        sweep_tag_q <= (sweep_tag_q == RdTagW'(NumRd - 1)) ? '0 : sweep_tag_q + 1'b1;

      rd_abandon_q <= rd_abandon;
      wr_abandon_q <= wr_abandon;
      rd_abandon_tag_q <= sweep_tag_q;
      wr_abandon_tag_q <= sweep_wtag;
    end
  end

  assign rd_abandon_valid_o = rd_abandon_q;
  assign rd_abandon_tag_o   = rd_abandon_tag_q;
  assign wr_abandon_valid_o = wr_abandon_q;
  assign wr_abandon_tag_o   = wr_abandon_tag_q;

  if (NumWr > NumRd) begin : gen_sweep_check
    $error("hsk_complete_sweep: the sweep needs no more write tags than read tags");
  end

`ifndef SYNTHESIS
  a_sweep_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(sweep_left_q) <= NumRd && int'(sweep_tag_q) < NumRd);
  a_grant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!grant_rd_i || !rd_sent_q[grant_rtag_i]) && (!grant_wr_i || !wr_sent_q[grant_wtag_i]));
  a_idle_ends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_left_q == '0 |=> !rd_abandon_valid_o && !wr_abandon_valid_o);
`endif

endmodule
