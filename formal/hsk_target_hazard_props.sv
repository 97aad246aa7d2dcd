// Hazard table properties, bound into every hsk_target_hazard
module hsk_target_hazard_props #(
    parameter  int unsigned Entries = 16,
    parameter  int unsigned PeerW   = 6,
    parameter  int unsigned BlockW  = 32,
    parameter  int unsigned SeqW    = 16,
    localparam int unsigned IdxW    = $clog2(Entries)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               insert_i,
    input logic [  PeerW-1:0] insert_src_i,
    input logic [ BlockW-1:0] insert_block_i,
    input logic [        3:0] insert_lines_i,
    input logic [   SeqW-1:0] insert_seq_i,
    input logic [   IdxW-1:0] next_idx_o,
    input logic               next_valid_o,
    input logic [Entries-1:0] free_i,
    input logic [  PeerW-1:0] query_src_i,
    input logic [ BlockW-1:0] query_block_i,
    input logic [        3:0] query_lines_i,
    input logic [   SeqW-1:0] query_mark_i,
    input logic [Entries-1:0] query_match_o,
    input logic [     IdxW:0] free_count_o
);

  localparam logic [SeqW-1:0] AgeLimit = SeqW'(1) << (SeqW - 1);

  // Writes held, as seen at the ports
  logic [Entries-1:0] held_q;
  logic [Entries-1:0][PeerW-1:0] src_q;
  logic [Entries-1:0][BlockW-1:0] block_q;
  logic [Entries-1:0][3:0] lines_q;
  logic [Entries-1:0][SeqW-1:0] seq_q;
  logic [SeqW-1:0] next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      src_q      <= '0;
      block_q    <= '0;
      lines_q    <= '0;
      seq_q      <= '0;
      next_seq_q <= '0;
    end else begin
      held_q <= held_q & ~free_i;
      if (insert_i) begin
        held_q[next_idx_o]  <= 1'b1;
        src_q[next_idx_o]   <= insert_src_i;
        block_q[next_idx_o] <= insert_block_i;
        lines_q[next_idx_o] <= insert_lines_i;
        seq_q[next_idx_o]   <= insert_seq_i;
        next_seq_q          <= insert_seq_i + 1'b1;
      end
    end
  end

  // A write is older than the read when more writes have been inserted since the write than
  // since the read took its mark. Both distances stay below half the sequence space.
  logic [SeqW-1:0] read_distance;
  logic [Entries-1:0] expected_match;
  logic [IdxW:0] held_count;
  logic ages_in_window;

  assign read_distance = next_seq_q - query_mark_i;

  always_comb begin
    held_count = '0;
    ages_in_window = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      logic [SeqW-1:0] write_distance;
      write_distance = next_seq_q - seq_q[e];
      expected_match[e] = held_q[e] && (src_q[e] == query_src_i) &&
          (block_q[e] == query_block_i) && ((lines_q[e] & query_lines_i) != '0) &&
          (write_distance > read_distance);
      held_count += (IdxW + 1)'(held_q[e]);
      if (held_q[e] && write_distance > AgeLimit) ages_in_window = 1'b0;
    end
  end

  // The compare holds while no held write has 32,768 younger ones and the read's mark is younger
  // than that, which the read queue and park table keep.
  logic query_in_window;

  assign query_in_window = ages_in_window && (read_distance < AgeLimit);

`ifdef FORMAL

  // Older overlapping writes match, and nothing else does
  always_comb begin
    if (rst_ni && query_in_window) begin
      assert (query_match_o == expected_match);
    end
  end

  // Next entry is free, never held twice
  always_comb begin
    if (rst_ni) begin
      assert (next_valid_o == (held_q != '1));
      if (next_valid_o) begin
        assert (!held_q[next_idx_o]);
      end
    end
  end

  // No entry lost
  always_comb begin
    if (rst_ni) begin
      assert (free_count_o == (IdxW + 1)'(Entries) - held_count);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (held_q == '1 && query_match_o[0] && query_match_o[Entries-1]);
      cover (held_q[0] && query_in_window && !query_match_o[0] &&
             block_q[0] == query_block_i && src_q[0] == query_src_i &&
             (lines_q[0] & query_lines_i) != '0);
    end
  end

`else

  // Older overlapping writes match, and nothing else does
  // The read queue presents unknown fields while it is empty.
  a_older_writes_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      query_in_window && !$isunknown({query_src_i, query_block_i, query_lines_i, query_mark_i})
      |-> query_match_o == expected_match);

  // Next entry is free, never held twice
  a_next_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_o == (held_q != '1) && (!next_valid_o || !held_q[next_idx_o]));

  // No entry lost
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_o == (IdxW + 1)'(Entries) - held_count);

`endif

endmodule
