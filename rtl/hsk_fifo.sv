// Flop FIFO with valid/ready on both sides
module hsk_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  data_t             push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output data_t             pop_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t mem_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;
  data_t read_view[2**PtrW];

  // Reads go through a view padded to a power of two. The pointer never passes Depth - 1, but the
  // equivalence proof of a unit with a three-entry FIFO gave no answer on the read past the end.
  for (genvar e = 0; e < 2 ** PtrW; e++) begin : g_view
    if (e < Depth) begin : g_entry
      assign read_view[e] = mem_q[e];
    end else begin : g_tied
      assign read_view[e] = '0;
    end
  end

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = read_view[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= push_data_i;
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ptr_q <= PtrW'(Depth - 1));
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o));
`endif

endmodule
