// Token bucket properties, bound into every hsk_token_bucket
module hsk_token_bucket_props #(
    parameter  int unsigned CostW  = 11,
    parameter  int unsigned FracW  = 16,
    parameter  int unsigned RateW  = 8 + FracW,
    parameter  int unsigned BurstW = 17,
    localparam int unsigned LevelW = BurstW + FracW
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enable_i,
    input logic [ RateW-1:0] rate_i,
    input logic [BurstW-1:0] burst_i,
    input logic [ CostW-1:0] cost_i,
    input logic              take_i,
    input logic              ok_o,
    input logic [LevelW-1:0] level_q
);

  // Wide enough for a level plus a rate plus a sign, so no sum below can wrap.
  localparam int unsigned WideW = LevelW + 3;

  typedef logic signed [WideW-1:0] wide_t;

  // Operands in level units
  wide_t level;
  wide_t burst;
  wide_t rate;
  wide_t cost;
  wide_t charge;
  wide_t unclamped;
  wide_t expected;

  assign level = wide_t'(level_q);
  assign burst = wide_t'({burst_i, {FracW{1'b0}}});
  assign rate = wide_t'(rate_i);
  assign cost = wide_t'({cost_i, {FracW{1'b0}}});
  assign charge = take_i ? cost : '0;
  assign unclamped = level + rate - charge;
  assign expected = (unclamped > burst) ? burst : unclamped;

  // Previous cycle
  logic               out_of_reset_q;
  logic  [BurstW-1:0] burst_q;
  logic  [ RateW-1:0] rate_q;
  logic               enable_q;
  wide_t              expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      burst_q        <= '0;
      rate_q         <= '0;
      enable_q       <= 1'b0;
      expected_q     <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      burst_q        <= burst_i;
      rate_q         <= rate_i;
      enable_q       <= enable_i;
      expected_q     <= expected;
    end
  end

  wide_t previous_burst;
  logic  can_start;
  logic  follows_rule;

  assign previous_burst = wide_t'({burst_q, {FracW{1'b0}}});

  // A window may open once the level has been clamped to the present burst.
  assign can_start = out_of_reset_q && enable_i && (burst_i == burst_q);

  // With enable low a take below the charge is allowed, and the level then restarts at the rate.
  assign follows_rule = out_of_reset_q && enable_q;

  // Arrival envelope: the least of burst + rate * N - granted over every window that ends now.
  // It obeys the bucket recurrence without the check, so it going negative means some window
  // moved more than burst + rate * N.
  logic  envelope_on_q;
  wide_t envelope_q;
  logic  envelope_continues;
  wide_t envelope_now;
  wide_t envelope_next;

  assign envelope_continues = envelope_on_q && can_start && (rate_i == rate_q);
  assign envelope_now = envelope_continues ? envelope_q : burst;
  assign envelope_next = (envelope_now + rate - charge > burst) ? burst :
      envelope_now + rate - charge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      envelope_on_q <= 1'b0;
      envelope_q    <= '0;
    end else begin
      envelope_on_q <= can_start;
      envelope_q    <= envelope_next;
    end
  end

`ifdef FORMAL

  // Level bounds
  always_comb begin
    if (rst_ni && out_of_reset_q) begin
      assert (level <= previous_burst);
    end
  end

  // Grant only when covered
  always_comb begin
    if (rst_ni) begin
      assert (ok_o == (!enable_i || level >= cost));
      if (take_i && enable_i) begin
        assert (unclamped >= 0);
      end
    end
  end

  // Level follows the bucket rule
  always_comb begin
    if (rst_ni && follows_rule) begin
      assert (level == expected_q);
    end
  end

  // Every window ending now
  always_comb begin
    if (rst_ni && can_start) begin
      assert (envelope_now >= 0);
      assert (envelope_now >= level);
    end
  end

`ifdef HSK_FORMAL_WINDOW

  // One explicit window, opened where the solver likes. It restates the envelope check literally
  // and is only run as a bounded check, because neither induction nor PDR finishes on its sums.
  localparam int unsigned WindowW = 8;
  localparam int unsigned SumW = ((LevelW > RateW) ? LevelW : RateW) + WindowW + 2;

  typedef logic [SumW-1:0] sum_t;

  (* anyseq *)logic               open_window;

  logic               window_on_q;
  logic [WindowW-1:0] window_cycles_q;
  sum_t               window_granted_q;
  sum_t               window_allowance_q;
  logic               window_continues;
  logic               window_on;
  sum_t               window_granted;
  sum_t               window_allowance;

  assign window_continues = window_on_q && can_start && (rate_i == rate_q) &&
      (window_cycles_q != '1);
  assign window_on = window_continues || (open_window && can_start);
  assign window_granted = window_continues ? window_granted_q : '0;
  assign window_allowance = window_continues ? window_allowance_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_on_q        <= 1'b0;
      window_cycles_q    <= '0;
      window_granted_q   <= '0;
      window_allowance_q <= '0;
    end else begin
      window_on_q        <= window_on;
      window_cycles_q    <= window_continues ? window_cycles_q + 1'b1 : WindowW'(1);
      window_granted_q   <= window_granted + (take_i ? sum_t'(cost) : '0);
      window_allowance_q <= window_allowance + sum_t'(rate_i);
    end
  end

  always_comb begin
    if (rst_ni && window_on) begin
      assert (window_granted <= sum_t'(burst) + window_allowance);
    end
    if (rst_ni && out_of_reset_q) begin
      cover (window_on && window_cycles_q > 4 && window_granted > sum_t'(burst));
    end
  end

`endif

  // Reachability
  always_comb begin
    if (rst_ni && out_of_reset_q) begin
      cover (enable_i && take_i && level == cost);
      cover (enable_i && !ok_o);
      cover (enable_i && level == burst && rate != 0);
    end
  end

`else

  // Level bounds
  a_level_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_of_reset_q |-> level <= previous_burst);

  // Grant only when covered
  // The shaper leaves the charge unknown while a partition's queue is empty.
  a_ok_matches_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown(cost_i) |-> ok_o == (!enable_i || level >= cost));
  a_take_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i && enable_i |-> unclamped >= 0);

  // Level follows the bucket rule
  a_level_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) follows_rule |-> level == expected_q);

  // Every window ending now
  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) can_start |-> envelope_now >= 0);
  a_envelope_above_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) can_start |-> envelope_now >= level);

`endif

endmodule
