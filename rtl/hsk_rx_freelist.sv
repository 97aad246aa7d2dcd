// Free list of landing lines in one bank: two pops and three pushes a cycle, full after reset
module hsk_rx_freelist #(
    parameter  int unsigned Depth  = 64,
    parameter  int unsigned Pushes = 3,
    localparam int unsigned IdxW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [       1:0]           pop_i,
    output logic [       1:0][IdxW-1:0] head_o,
    output logic [CountW-1:0]           count_o,
    input  logic [Pushes-1:0]           push_valid_i,
    input  logic [Pushes-1:0][IdxW-1:0] push_idx_i
);

  logic [Depth-1:0][IdxW-1:0] mem_q;
  logic [IdxW-1:0] rd_ptr_q;
  logic [IdxW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [1:0] pops_q;
  logic [1:0] pops;
  logic [1:0] pushes;
  logic [Pushes-1:0][IdxW-1:0] push_rank;
  logic [IdxW-1:0] rd_ptr;
  logic [CountW-1:0] count;

  // The pops arrive late from the parser, so they are registered and taken off the read pointer
  // and the count in the next cycle, after the flops. rd_ptr and count are the exact values.
  assign pops = 2'(pop_i[0]) + 2'(pop_i[1]);
  always_comb begin
    logic [1:0] taken;
    taken = '0;
    for (int k = 0; k < Pushes; k++) begin
      push_rank[k] = wr_ptr_q + IdxW'(taken);
      taken = taken + 2'(push_valid_i[k]);
    end
    pushes = taken;
  end

  assign rd_ptr = rd_ptr_q + IdxW'(pops_q);
  assign count = count_q - CountW'(pops_q);

  assign head_o[0] = mem_q[rd_ptr];
  assign head_o[1] = mem_q[rd_ptr+1'b1];
  assign count_o = count;

  // the list starts full, holding every line of the bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) mem_q[i] <= IdxW'(i);
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= CountW'(Depth);
      pops_q   <= '0;
    end else begin
      for (int k = 0; k < Pushes; k++) begin
        if (push_valid_i[k]) mem_q[push_rank[k]] <= push_idx_i[k];
      end
      wr_ptr_q <= wr_ptr_q + IdxW'(pushes);
      rd_ptr_q <= rd_ptr;
      count_q  <= count + CountW'(pushes);
      pops_q   <= pops;
    end
  end

`ifndef SYNTHESIS
  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[1] |-> pop_i[0]);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(pops) <= int'(count));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(count) + int'(pushes) - int'(pops) <= Depth);
`endif

endmodule
