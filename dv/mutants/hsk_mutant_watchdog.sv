// Cycle watchdog for mutant runs, bound into the testbench top by the mutant runner
module hsk_mutant_watchdog (
    input logic clk_i
);

  longint unsigned cycles = 0;
  longint unsigned limit = 0;

  initial begin
    if (!$value$plusargs("mutant_cycles=%d", limit)) limit = 0;
  end

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (limit != 0 && cycles >= limit) begin
      $display("FAIL mutant watchdog: no end after %0d cycles", cycles);
      $fatal(1, "mutant watchdog");
    end
  end

  final $display("MUTANT_CYCLES %0d", cycles);

endmodule
