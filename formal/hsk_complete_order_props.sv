// Per-ID order list properties, bound into every hsk_complete_order
module hsk_complete_order_props #(
    parameter int unsigned NumTags = 256,
    parameter int unsigned TagW    = 8,
    parameter int unsigned NumIds  = 256,
    parameter int unsigned IdW     = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               a_valid_i,
    input logic [    IdW-1:0] a_id_i,
    input logic [   TagW-1:0] a_tag_i,
    input logic               b_valid_i,
    input logic [    IdW-1:0] b_id_i,
    input logic [   TagW-1:0] b_tag_i,
    input logic [NumTags-1:0] ready_i,
    input logic               pick_valid_o,
    input logic               pick_ready_i,
    input logic [   TagW-1:0] pick_tag_o,
    input logic [    IdW-1:0] pick_id_o
);

  logic pick_fire;

  assign pick_fire = pick_valid_o && pick_ready_i;

  // Tags listed and the ID of each, as seen at the ports
  logic [NumTags-1:0] listed_q;
  logic [IdW-1:0] id_q[NumTags];
  logic [NumTags-1:0] listed_now;

  always_comb begin
    listed_now = listed_q;
    if (pick_fire) listed_now[pick_tag_o] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      for (int t = 0; t < NumTags; t++) id_q[t] <= '0;
    end else begin
      listed_q <= listed_now;
      if (a_valid_i) begin
        listed_q[a_tag_i] <= 1'b1;
        id_q[a_tag_i] <= a_id_i;
      end
      if (b_valid_i) begin
        listed_q[b_tag_i] <= 1'b1;
        id_q[b_tag_i] <= b_id_i;
      end
    end
  end

  // The oldest listed tag of every ID, the only one that may leave, and the oldest once this
  // cycle's pick has left. The prover keeps a matrix of which listed tag came before which, and
  // simulation keeps a queue per ID, which is the same order and far cheaper at 256 tags.
  logic [NumTags-1:0] oldest;
  logic [NumTags-1:0] oldest_after;

`ifdef FORMAL

  logic [NumTags-1:0] before_q[NumTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) before_q[t] <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        before_q[t] <= before_q[t] & listed_now;
      end
      if (a_valid_i) before_q[a_tag_i] <= listed_now;
      if (b_valid_i) begin
        before_q[b_tag_i] <= listed_now;
        if (a_valid_i) before_q[b_tag_i][a_tag_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      oldest[t] = listed_q[t];
      oldest_after[t] = listed_now[t];
      for (int u = 0; u < NumTags; u++) begin
        if (before_q[t][u] && listed_q[u] && id_q[u] == id_q[t]) oldest[t] = 1'b0;
        if (before_q[t][u] && listed_now[u] && id_q[u] == id_q[t]) oldest_after[t] = 1'b0;
      end
    end
  end

`else

  logic [TagW-1:0] order_q[NumIds][$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < NumIds; x++) order_q[x].delete();
    end else begin
      if (pick_fire && order_q[pick_id_o].size() != 0 && order_q[pick_id_o][0] == pick_tag_o) begin
        void'(order_q[pick_id_o].pop_front());
      end
      if (a_valid_i) order_q[a_id_i].push_back(a_tag_i);
      if (b_valid_i) order_q[b_id_i].push_back(b_tag_i);
    end
  end

  always_comb begin
    oldest = '0;
    oldest_after = '0;
    for (int x = 0; x < NumIds; x++) begin
      if (order_q[x].size() != 0) oldest[order_q[x][0]] = 1'b1;
      if (order_q[x].size() != 0 && !(pick_fire && order_q[x][0] == pick_tag_o)) begin
        oldest_after[order_q[x][0]] = 1'b1;
      end else if (order_q[x].size() > 1) begin
        oldest_after[order_q[x][1]] = 1'b1;
      end
    end
  end

`endif

  logic pick_allowed;
  logic offer_due_q;

  assign pick_allowed = listed_q[pick_tag_o] && oldest[pick_tag_o] && ready_i[pick_tag_o] &&
      (id_q[pick_tag_o] == pick_id_o);

  // The pick may be a register, so a tag that is ready and oldest once this cycle's pick has left
  // must be offered in the next cycle. That includes the successor of the pick, so one ID can be
  // served on consecutive cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offer_due_q <= 1'b0;
    else offer_due_q <= (oldest_after & ready_i) != '0;
  end

`ifdef FORMAL

  // A pick takes the oldest tag of its ID, and only once
  always_comb begin
    if (rst_ni && pick_valid_o) begin
      assert (pick_allowed);
    end
  end

  // Nothing is stuck behind a tag that has left
  always_comb begin
    if (rst_ni && offer_due_q) begin
      assert (pick_valid_o);
    end
  end

  // Reachability
  logic fired_q;
  logic [IdW-1:0] fired_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
      fired_id_q <= '0;
    end else begin
      fired_q <= pick_fire;
      fired_id_q <= pick_id_o;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (pick_fire && a_valid_i && b_valid_i && a_id_i == b_id_i && a_id_i == pick_id_o);
      cover (listed_q == '1 && pick_fire);
      cover (fired_q && pick_fire && fired_id_q == pick_id_o);
    end
  end

`else

  // A pick takes the oldest tag of its ID, and only once
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> pick_allowed)
  else $error("hsk_complete_order: tag %0d of ID %0d picked out of order", pick_tag_o, pick_id_o);

  // Nothing is stuck behind a tag that has left
  a_pick_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_due_q |-> pick_valid_o)
  else $error("hsk_complete_order: a ready list head was not offered");

`endif

endmodule
