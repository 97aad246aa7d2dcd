// Replay free list properties, bound into every hsk_tx_replay_buf
module hsk_tx_replay_buf_props #(
    parameter  int unsigned NumLines = 256,
    localparam int unsigned LineW    = $clog2(NumLines),
    localparam int unsigned CountW   = $clog2(NumLines + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              alloc_valid_i,
    input logic [ LineW-1:0] alloc_line_o,
    input logic              free_valid_i,
    input logic [ LineW-1:0] free_line_i,
    input logic [CountW-1:0] free_count_o
);

  // Lines handed out and not yet returned, as seen at the ports
  logic [NumLines-1:0] in_use_q;
  logic [CountW-1:0] in_use_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      if (free_valid_i) in_use_q[free_line_i] <= 1'b0;
      if (alloc_valid_i) in_use_q[alloc_line_o] <= 1'b1;
    end
  end

  always_comb begin
    in_use_count = '0;
    for (int line = 0; line < NumLines; line++) in_use_count += CountW'(in_use_q[line]);
  end

`ifdef FORMAL

  // No line held twice
  always_comb begin
    if (rst_ni && alloc_valid_i) begin
      assert (!in_use_q[alloc_line_o]);
    end
  end

  // No line lost
  always_comb begin
    if (rst_ni) begin
      assert (free_count_o == CountW'(NumLines) - in_use_count);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (free_count_o == '0 && free_valid_i);
      cover (free_count_o == CountW'(1) && alloc_valid_i && free_valid_i);
    end
  end

`else

  // No line held twice
  a_alloc_not_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> !in_use_q[alloc_line_o])
  else $error("hsk_tx_replay_buf: line %0d handed out while in use", alloc_line_o);

  // No line lost
  a_free_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_o == CountW'(NumLines) - in_use_count)
  else $error("hsk_tx_replay_buf: free count %0d with %0d lines in use", free_count_o,
              in_use_count);

`endif

endmodule
