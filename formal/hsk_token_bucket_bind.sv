// Attach the bucket properties to every instance
bind hsk_token_bucket hsk_token_bucket_props #(
    .CostW (CostW),
    .FracW (FracW),
    .RateW (RateW),
    .BurstW(BurstW)
) u_props (
    .clk_i,
    .rst_ni,
    .enable_i,
    .rate_i,
    .burst_i,
    .cost_i,
    .take_i,
    .ok_o,
    .level_q
);
