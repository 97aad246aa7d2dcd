// Proof harness for one token bucket
module hsk_token_bucket_formal #(
    parameter int unsigned CostW  = 11,
    parameter int unsigned FracW  = 16,
    parameter int unsigned RateW  = 8 + FracW,
    parameter int unsigned BurstW = 17
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enable_i,
    input logic [ RateW-1:0] rate_i,
    input logic [BurstW-1:0] burst_i,
    input logic [ CostW-1:0] cost_i,
    input logic              want_i
);

  logic ok;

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

  // The shaper grants a partition only while its bucket reports ok.
  logic take;

  assign take = want_i && ok;

  hsk_token_bucket #(
      .CostW (CostW),
      .FracW (FracW),
      .RateW (RateW),
      .BurstW(BurstW)
  ) u_bucket (
      .clk_i,
      .rst_ni,
      .enable_i,
      .rate_i,
      .burst_i,
      .cost_i,
      .take_i(take),
      .ok_o  (ok)
  );

endmodule
