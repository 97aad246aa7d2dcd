// Token bucket of one partition, in bytes with 16 fractional bits
module hsk_token_bucket #(
    parameter  int unsigned CostW  = 11,
    parameter  int unsigned FracW  = 16,
    parameter  int unsigned RateW  = 8 + FracW,
    parameter  int unsigned BurstW = 17,
    localparam int unsigned LevelW = BurstW + FracW
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic [ RateW-1:0] rate_i,
    input  logic [BurstW-1:0] burst_i,
    input  logic [ CostW-1:0] cost_i,
    input  logic              take_i,
    output logic              ok_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned IntW = LevelW - FracW;
  // signed room for an integer level plus a rate, less a charge
  localparam int unsigned WideW = IntW + 3;
  localparam logic [LevelW-1:0] FullLevel = {1'b1, {(LevelW - 1) {1'b0}}};

  typedef logic signed [WideW-1:0] wide_t;

  logic  [LevelW-1:0] level_q;
  logic  [LevelW-1:0] level_d;
  logic  [LevelW-1:0] cost_level;
  logic  [LevelW-1:0] burst_level;
  logic  [LevelW-1:0] keep_level;
  logic  [LevelW-1:0] take_level;
  logic  [ FracW-1:0] frac_sum;
  logic               frac_carry;
  logic               frac_nonzero;
  wide_t              level_int;
  wide_t              rate_int;
  wide_t              cost_int;
  wide_t              burst_int;
  wide_t [       1:0] keep_int;
  wide_t [       1:0] take_int;
  logic  [       1:0] keep_over;
  logic  [       1:0] take_over;

  assign cost_level = {{(LevelW - CostW - FracW) {1'b0}}, cost_i, {FracW{1'b0}}};
  assign burst_level = {burst_i, {FracW{1'b0}}};

  // Charges and bursts are whole bytes, so only the integer part of a sum is compared with them.
  // The integer sums are built for both carries out of the fraction and the carry picks one at
  // the end, which keeps the refill, the charge and the burst compare off one long carry chain.
  assign {frac_carry, frac_sum} = {1'b0, level_q[FracW-1:0]} + {1'b0, rate_i[FracW-1:0]};
  assign frac_nonzero = frac_sum != '0;

  assign level_int = wide_t'(level_q[LevelW-1:FracW]);
  assign rate_int = wide_t'(rate_i[RateW-1:FracW]);
  assign cost_int = wide_t'(cost_i);
  assign burst_int = wide_t'(burst_i);

  for (genvar carry = 0; carry < 2; carry++) begin : gen_carry
    assign keep_int[carry] = level_int + rate_int + wide_t'(carry);
    assign take_int[carry] = level_int + rate_int + wide_t'(carry) - cost_int;
    assign keep_over[carry] = (keep_int[carry] > burst_int) ||
        (keep_int[carry] == burst_int && frac_nonzero);
    assign take_over[carry] = (take_int[carry] > burst_int) ||
        (take_int[carry] == burst_int && frac_nonzero);
  end

  // Both candidates are saturated before the take arrives, so the late grant only drives the
  // final select.
  always_comb begin
    keep_level = keep_over[frac_carry] ? burst_level : {keep_int[frac_carry][IntW-1:0], frac_sum};
    if (level_int >= cost_int) begin
      take_level = take_over[frac_carry] ? burst_level : {take_int[frac_carry][IntW-1:0], frac_sum};
    end else begin
      take_level = ({{(LevelW - RateW) {1'b0}}, rate_i} > burst_level) ?
          burst_level : LevelW'(rate_i);
    end
  end

  assign level_d = take_i ? take_level : keep_level;

  // The bucket starts full at the largest burst. A smaller burst clamps it at the next edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= FullLevel;
    end else begin
      level_q <= level_d;
    end
  end

  assign ok_o = !enable_i || (level_q >= cost_level);
  assign level_o = level_q;

`ifndef SYNTHESIS
  a_take_only_when_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i && enable_i |-> level_q >= cost_level);
  a_level_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> level_q <= $past(burst_level));
`endif

endmodule
