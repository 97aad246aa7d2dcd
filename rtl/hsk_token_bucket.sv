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
    output logic              ok_o
);

  // One extra bit holds level plus rate before saturation.
  localparam int unsigned SumW = LevelW + 1;
  localparam logic [LevelW-1:0] FullLevel = {1'b1, {(LevelW - 1) {1'b0}}};

  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic [LevelW-1:0] cost_level;
  logic [LevelW-1:0] burst_level;
  logic [  SumW-1:0] refill;
  logic [  SumW-1:0] refill_after_take;
  logic [LevelW-1:0] keep_level;
  logic [LevelW-1:0] take_level;

  assign cost_level = {{(LevelW - CostW - FracW) {1'b0}}, cost_i, {FracW{1'b0}}};
  assign burst_level = {burst_i, {FracW{1'b0}}};

  // Both candidates are saturated before the take arrives, so the late grant only drives the
  // final select.
  assign refill = {1'b0, level_q} + SumW'(rate_i);
  assign refill_after_take = (level_q >= cost_level) ? refill - SumW'(cost_level) : SumW'(rate_i);
  assign keep_level = (refill > SumW'(burst_level)) ? burst_level : refill[LevelW-1:0];
  assign take_level = (refill_after_take > SumW'(burst_level)) ?
      burst_level : refill_after_take[LevelW-1:0];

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

`ifndef SYNTHESIS
  a_take_only_when_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i && enable_i |-> level_q >= cost_level);
  a_level_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> level_q <= $past(burst_level));
`endif

endmodule
