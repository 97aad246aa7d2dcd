// Proof harness for the write hazard table
module hsk_target_hazard_formal
  import hsk_pkg::*;
#(
    parameter int unsigned HazardSlots = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      insert_i,
    input logic [         PeerW-1:0] insert_src_i,
    input logic [HbmAddrW-ByteIdxW-1:0] insert_block_i,
    input logic [               3:0] insert_lines_i,
    input logic [       HazardSlots-1:0] free_i,
    input logic [         PeerW-1:0] query_src_i,
    input logic [HbmAddrW-ByteIdxW-1:0] query_block_i,
    input logic [               3:0] query_lines_i,
    input logic [              15:0] query_mark_i
);

  function automatic hsk_cfg_t proof_cfg();
    hsk_cfg_t cfg;
    cfg = DefaultCfg;
    cfg.NumHazardEntries = HazardSlots;
    return cfg;
  endfunction

  localparam hsk_cfg_t Cfg = proof_cfg();
  localparam int unsigned IdxW = $clog2(HazardSlots);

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

  logic [IdxW-1:0] next_idx;
  logic next_valid;
  logic [HazardSlots-1:0] query_match;
  logic [IdxW:0] free_count;
  logic [1:0] free_num;
  logic [15:0] wseq_q;

  // Write sequence numbers, one per insert, as the target stamps them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wseq_q <= '0;
    else if (insert_i) wseq_q <= wseq_q + 1'b1;
  end

  // The write side inserts only into a free entry, and frees held entries at most two a cycle.
  logic [HazardSlots-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q & ~free_i;
      if (insert_i) held_q[next_idx] <= 1'b1;
    end
  end

  always_comb begin
    free_num = '0;
    for (int e = 0; e < HazardSlots; e++) free_num += 2'(free_i[e]);
  end

  always_comb begin
    if (rst_ni) begin
      assume (!insert_i || next_valid);
      assume ((free_i & ~held_q) == '0);
      assume ($countones(free_i) <= 2);
    end
  end

  hsk_target_hazard #(
      .Cfg(Cfg)
  ) u_hazard (
      .clk_i,
      .rst_ni,
      .insert_i,
      .insert_src_i,
      .insert_block_i,
      .insert_lines_i,
      .insert_seq_i (wseq_q),
      .next_idx_o   (next_idx),
      .next_valid_o (next_valid),
      .free_i,
      .free_num_i   (free_num),
      .query_src_i,
      .query_block_i,
      .query_lines_i,
      .query_mark_i,
      .query_match_o(query_match),
      .free_count_o (free_count)
  );

  // Induction helpers: the table holds what the ports wrote into it
  always_comb begin
    if (rst_ni) begin
      assert (u_hazard.u_props.next_seq_q == wseq_q);
      assert (u_hazard.u_props.held_q == held_q);
      assert (u_hazard.valid_q == held_q);
      for (int e = 0; e < HazardSlots; e++) begin
        if (held_q[e]) begin
          assert (u_hazard.src_q[e] == u_hazard.u_props.src_q[e]);
          assert (u_hazard.block_q[e] == u_hazard.u_props.block_q[e]);
          assert (u_hazard.lines_q[e] == u_hazard.u_props.lines_q[e]);
          assert (u_hazard.seq_q[e] == u_hazard.u_props.seq_q[e]);
        end
      end
    end
  end

endmodule
