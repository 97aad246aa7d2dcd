// Lane queue: up to four in and one out a cycle, with fall-through when empty
module hsk_rx_items
  import hsk_pkg::*;
  import hsk_rx_pkg::*;
#(
    parameter type item_t = rx_item_t,
    parameter int unsigned Depth = ItemDepth,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [SlotsPerBeat-1:0] push_valid_i,
    input  item_t [SlotsPerBeat-1:0] push_item_i,
    input  logic                     pop_ready_i,
    output logic                     pop_valid_o,
    output item_t                    pop_item_o,
    output logic  [             7:0] free_o,
    // Rewrites the masked bits of the newest entry stored before this cycle's pushes. It must not
    // leave in this cycle, so at least two are stored.
    input  logic                     amend_valid_i = 1'b0,
    input  item_t                    amend_mask_i = '0,
    input  item_t                    amend_item_i = '0
);

  localparam int unsigned ItemW = $bits(item_t);
  localparam int unsigned LowW = ItemW / 2;
  localparam int unsigned HighW = ItemW - LowW;

  // two halves, so that each array stays within what synthesis keeps in flops
  logic [LowW-1:0] mem_low_q[Depth];
  logic [HighW-1:0] mem_high_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;

  logic empty;
  logic [LaneIdxW-1:0] first_lane;
  logic pop;
  logic through;
  logic [SlotsPerBeat-1:0] store;
  logic [SlotsPerBeat-1:0][2:0] rank;
  logic [2:0] pushed;

  assign empty = (count_q == '0);

  always_comb begin
    first_lane = '0;
    for (int j = SlotsPerBeat - 1; j >= 0; j--) begin
      if (push_valid_i[j]) first_lane = LaneIdxW'(j);
    end
  end

  // The read goes through a view padded to a power of two with tied entries, so its index never
  // leaves the array.
  logic [ItemW-1:0] read_view[2**PtrW];

  for (genvar e = 0; e < 2 ** PtrW; e++) begin : g_view
    if (e < Depth) begin : g_entry
      assign read_view[e] = {mem_high_q[e], mem_low_q[e]};
    end else begin : g_tied
      assign read_view[e] = '0;
    end
  end

  assign pop_valid_o = !empty || (push_valid_i != '0);
  assign pop_item_o = empty ? push_item_i[first_lane] : item_t'(read_view[rd_ptr_q]);
  assign pop = pop_valid_o && pop_ready_i;
  assign through = empty && pop;

  // the item that falls through is not stored
  always_comb begin
    logic [2:0] count;
    count = '0;
    for (int j = 0; j < SlotsPerBeat; j++) begin
      store[j] = push_valid_i[j] && !(through && (LaneIdxW'(j) == first_lane));
      rank[j] = count;
      count = count + 3'(store[j]);
    end
    pushed = count;
  end

  function automatic logic [PtrW-1:0] wrap(input logic [PtrW-1:0] ptr, input logic [2:0] step);
    logic [PtrW:0] sum;
    sum = {1'b0, ptr} + (PtrW + 1)'(step);
    if (sum >= (PtrW + 1)'(Depth)) sum = sum - (PtrW + 1)'(Depth);
    return sum[PtrW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wrap(wr_ptr_q, pushed);
      if (pop && !through) rd_ptr_q <= wrap(rd_ptr_q, 3'd1);
      count_q <= count_q + CountW'(pushed) - CountW'(pop && !through);
    end
  end

  // newest stored entry
  logic [PtrW-1:0] tail_ptr;

  assign tail_ptr = (wr_ptr_q == '0) ? PtrW'(Depth - 1) : wr_ptr_q - 1'b1;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (store[j]) begin
        mem_low_q[wrap(wr_ptr_q, rank[j])]  <= push_item_i[j][LowW-1:0];
        mem_high_q[wrap(wr_ptr_q, rank[j])] <= push_item_i[j][ItemW-1:LowW];
      end
    end
    for (int e = 0; e < Depth; e++) begin
      if (amend_valid_i && (tail_ptr == PtrW'(e))) begin
        mem_low_q[e] <= (mem_low_q[e] & ~amend_mask_i[LowW-1:0]) |
            (amend_item_i[LowW-1:0] & amend_mask_i[LowW-1:0]);
        mem_high_q[e] <= (mem_high_q[e] & ~amend_mask_i[ItemW-1:LowW]) |
            (amend_item_i[ItemW-1:LowW] & amend_mask_i[ItemW-1:LowW]);
      end
    end
  end

  assign free_o = 8'(Depth) - 8'(count_q);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) + int'(pushed) <= Depth);
  a_amend_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amend_valid_i |-> count_q > CountW'(1));
`endif

endmodule
