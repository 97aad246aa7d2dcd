// Fault log: a small FIFO that takes several reports a cycle.
// Reports arriving together are stored in port order while room remains; the rest are counted in a
// saturating overflow count and dropped. Software reads the oldest entry and pops it. The pop comes
// from a flop (the CSR decodes it in the APB setup phase), and the dropped reports are added to the
// overflow count a cycle later, so nothing from the APB port or the accept logic meets the adder.
module hsk_csr_fault_log
  import hsk_pkg::*;
#(
    parameter int unsigned NumSources = 5,
    parameter int unsigned Depth = 16,
    parameter int unsigned OverflowW = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic   [NumSources-1:0] report_valid_i,
    input  fault_t [NumSources-1:0] report_i,
    input  logic                    pop_i,
    output logic                    head_valid_o,
    output fault_t                  head_o,
    output logic   [    CountW-1:0] count_o,
    output logic   [ OverflowW-1:0] overflow_count_o,
    output logic                    overflow_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SrcCountW = $clog2(NumSources + 1);

  fault_t entry_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [OverflowW-1:0] overflow_count_q;

  logic pop;
  logic [CountW-1:0] room;
  logic [NumSources-1:0] accept;
  logic [NumSources-1:0][PtrW-1:0] slot;
  logic [SrcCountW-1:0] num_accepted;
  logic [SrcCountW-1:0] num_dropped;
  logic [SrcCountW-1:0] dropped_q;

  assign pop  = pop_i && (count_q != '0);
  assign room = CountW'(Depth) - count_q + CountW'(pop);

  // Place each report behind the ones of lower port number. Every source compares its own rank
  // with the room in parallel, rather than walking a chain over the sources.
  always_comb begin
    logic [SrcCountW-1:0] ahead;
    for (int i = 0; i < NumSources; i++) begin
      ahead = '0;
      for (int k = 0; k < i; k++) ahead = ahead + SrcCountW'(report_valid_i[k]);
      accept[i] = report_valid_i[i] && (CountW'(ahead) < room);
      slot[i]   = wr_ptr_q + PtrW'(ahead);
    end
  end

  always_comb begin
    num_accepted = '0;
    num_dropped  = '0;
    for (int i = 0; i < NumSources; i++) begin
      num_accepted = num_accepted + SrcCountW'(accept[i]);
      num_dropped  = num_dropped + SrcCountW'(report_valid_i[i] && !accept[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumSources; i++) begin
      if (accept[i]) entry_q[slot[i]] <= report_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
      overflow_count_q <= '0;
      dropped_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(num_accepted);
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q   <= count_q + CountW'(num_accepted) - CountW'(pop);
      dropped_q <= num_dropped;
      if (dropped_q != '0) begin
        if (overflow_count_q > ~OverflowW'(dropped_q)) overflow_count_q <= '1;
        else overflow_count_q <= overflow_count_q + OverflowW'(dropped_q);
      end
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_o = head_valid_o ? entry_q[rd_ptr_q] : '0;
  assign count_o = count_q;
  assign overflow_count_o = overflow_count_q;
  assign overflow_o = num_dropped != '0;

`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PtrW)
    else $error("hsk_csr_fault_log: Depth must be a power of two");
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_pointers_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PtrW'(wr_ptr_q - rd_ptr_q) == PtrW'(count_q));
  a_full_or_nothing_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overflow_o |-> CountW'(num_accepted) == room);
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == $past(
      count_q
  ) + CountW'($past(
      num_accepted
  )) - CountW'($past(
      pop
  )));
`endif

endmodule
