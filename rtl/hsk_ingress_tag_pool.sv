// Tag pool with a 2-bit generation per tag
module hsk_ingress_tag_pool
  import hsk_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter int unsigned TagW = 8,
    localparam int unsigned CountW = $clog2(NumTags + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // allocation
    output logic              avail_o,
    output logic [  TagW-1:0] tag_o,
    output logic [  GenW-1:0] gen_o,
    input  logic              take_i,
    // return from complete
    input  logic              free_valid_i,
    input  logic [  TagW-1:0] free_tag_i,
    output logic [CountW-1:0] free_count_o
);

  localparam int unsigned PtrW = $clog2(NumTags);

  // Tags below fresh_q have been handed out at least once. The rest come out of
  // reset free without any storage being initialised.
  logic [CountW-1:0] fresh_q;
  logic [TagW-1:0] returned_q[NumTags];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] returned_count_q;
  logic [GenW-1:0] gen_q[NumTags];
  logic use_fresh;
  logic take_returned;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(NumTags - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // head of the pool
  assign use_fresh = (fresh_q != CountW'(NumTags));
  assign avail_o = use_fresh || (returned_count_q != '0);
  assign tag_o = use_fresh ? TagW'(fresh_q) : returned_q[rd_ptr_q];
  assign gen_o = gen_q[tag_o];
  assign take_returned = take_i && !use_fresh;
  assign free_count_o = (CountW'(NumTags) - fresh_q) + returned_count_q;

  // counters and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      returned_count_q <= '0;
    end else begin
      if (take_i && use_fresh) fresh_q <= fresh_q + 1'b1;
      if (take_returned) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (free_valid_i) wr_ptr_q <= next_ptr(wr_ptr_q);
      returned_count_q <= returned_count_q + CountW'(free_valid_i) - CountW'(take_returned);
    end
  end

  // returned tags
  always_ff @(posedge clk_i) begin
    if (free_valid_i) returned_q[wr_ptr_q] <= free_tag_i;
  end

  // generations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < NumTags; tag++) gen_q[tag] <= '0;
    end else if (free_valid_i) begin
      gen_q[free_tag_i] <= gen_q[free_tag_i] + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [NumTags-1:0] allocated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      if (free_valid_i) allocated_q[free_tag_i] <= 1'b0;
      if (take_i) allocated_q[tag_o] <= 1'b1;
    end
  end

  a_take_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o)
  else $error("tag pool: take while empty");
  a_no_double_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !allocated_q[tag_o])
  else $error("tag pool: tag %0d handed out twice", tag_o);
  a_free_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> int'(free_tag_i) < NumTags && allocated_q[free_tag_i])
  else $error("tag pool: free of tag %0d that is not allocated", free_tag_i);
  a_fresh_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q <= CountW'(NumTags));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returned_count_q <= fresh_q);
  a_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_count_o) + $countones(
      allocated_q
  ) == NumTags);
`endif

endmodule
