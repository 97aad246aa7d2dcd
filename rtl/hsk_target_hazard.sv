// Write hazard table: held and outstanding writes per source, by 64-byte line
module hsk_target_hazard
  import hsk_pkg::*;
#(
    parameter hsk_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Entries = Cfg.NumHazardEntries,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned BlockW = HbmAddrW - ByteIdxW,
    localparam int unsigned SeqW = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // insert at write push, into the entry named by next_idx_o
    input  logic               insert_i,
    input  logic [  PeerW-1:0] insert_src_i,
    input  logic [ BlockW-1:0] insert_block_i,
    input  logic [        3:0] insert_lines_i,
    input  logic [   SeqW-1:0] insert_seq_i,
    output logic [   IdxW-1:0] next_idx_o,
    output logic               next_valid_o,
    // clear at B or drop
    input  logic [Entries-1:0] free_i,
    input  logic [        1:0] free_num_i,
    // query: older writes from the same source that overlap the lines
    input  logic [  PeerW-1:0] query_src_i,
    input  logic [ BlockW-1:0] query_block_i,
    input  logic [        3:0] query_lines_i,
    input  logic [   SeqW-1:0] query_mark_i,
    output logic [Entries-1:0] query_match_o,
    output logic [     IdxW:0] free_count_o
);

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][PeerW-1:0] src_q;
  logic [Entries-1:0][BlockW-1:0] block_q;
  logic [Entries-1:0][3:0] lines_q;
  logic [Entries-1:0][SeqW-1:0] seq_q;
  logic [Entries-1:0] valid_d;
  logic [IdxW-1:0] next_idx_q;
  logic next_valid_q;
  logic [IdxW:0] free_count_q;

  // Query
  // An entry is older than the read when its sequence number precedes the read's mark. The compare
  // is serial, so it holds as long as no write outlives 32,768 younger ones.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [SeqW-1:0] distance;
      distance = seq_q[e] - query_mark_i;
      query_match_o[e] = valid_q[e] && (src_q[e] == query_src_i) &&
          (block_q[e] == query_block_i) && ((lines_q[e] & query_lines_i) != '0) && distance[SeqW-1];
    end
  end

  // Next free entry
  always_comb begin
    valid_d = valid_q & ~free_i;
    if (insert_i) valid_d[next_idx_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      next_idx_q <= '0;
      next_valid_q <= 1'b1;
      free_count_q <= (IdxW + 1)'(Entries);
    end else begin
      valid_q <= valid_d;
      next_valid_q <= 1'b0;
      next_idx_q <= '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (!valid_d[e]) begin
          next_valid_q <= 1'b1;
          next_idx_q   <= IdxW'(e);
        end
      end
      free_count_q <= free_count_q + (IdxW + 1)'(free_num_i) - (IdxW + 1)'(insert_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i) begin
      src_q[next_idx_q]   <= insert_src_i;
      block_q[next_idx_q] <= insert_block_i;
      lines_q[next_idx_q] <= insert_lines_i;
      seq_q[next_idx_q]   <= insert_seq_i;
    end
  end

  assign next_idx_o   = next_idx_q;
  assign next_valid_o = next_valid_q;
  assign free_count_o = free_count_q;

`ifndef SYNTHESIS
  a_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_i |-> next_valid_q)
  else $error("hsk_target_hazard: insert with the table full");

  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_i & ~valid_q) == '0)
  else $error("hsk_target_hazard: entry freed twice");

  a_free_num :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_num_i) == $countones(free_i));

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_count_q) == Entries - $countones(
      valid_q
  ));
`endif

endmodule
