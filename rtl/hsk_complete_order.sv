// Per-ID ordered lists of tags with a round-robin pick among the ready list heads.
// Each AXI ID keeps a singly linked list of its tags in acceptance order, and only a list head
// may be picked. The pick is a register loaded a cycle ahead from the heads as they will stand
// once the current pick leaves, its successor included, so one ID can still be served on
// consecutive cycles. Two appends a cycle are taken (A ahead of B), and either may land in a
// list whose last tag is being picked.
module hsk_complete_order #(
    parameter int unsigned NumTags = 256,
    parameter int unsigned TagW = 8,
    parameter int unsigned NumIds = 256,
    parameter int unsigned IdW = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // appends, A ordered before B
    input  logic               a_valid_i,
    input  logic [    IdW-1:0] a_id_i,
    input  logic [   TagW-1:0] a_tag_i,
    input  logic               b_valid_i,
    input  logic [    IdW-1:0] b_id_i,
    input  logic [   TagW-1:0] b_tag_i,
    // tags whose response may go out once they head their list (a ready bit never falls while
    // its tag is listed)
    input  logic [NumTags-1:0] ready_i,
    // pick
    output logic               pick_valid_o,
    input  logic               pick_ready_i,
    output logic [   TagW-1:0] pick_tag_o,
    output logic [    IdW-1:0] pick_id_o
);

  logic [IdW-1:0] id_q[NumTags];
  logic [TagW-1:0] next_q[NumTags];
  logic [NumTags-1:0] head_q;
  logic [NumTags-1:0] has_next_q;
  logic [TagW-1:0] tail_q[NumIds];
  logic [NumIds-1:0] busy_q;
  logic [TagW-1:0] rr_tag_q;
  logic [NumTags-1:0] rr_mask;

  // registered pick and a copy of its link
  logic pick_valid_q;
  logic [TagW-1:0] pick_tag_q;
  logic [IdW-1:0] pick_id_q;
  logic pick_has_next_q;
  logic [TagW-1:0] pick_next_q;

  logic [TagW-1:0] next_d[NumTags];
  logic [NumTags-1:0] has_next_d;
  logic [NumTags-1:0] head_d;

  logic [NumTags-1:0] candidates;
  logic [NumTags-1:0] new_onehot;
  logic new_valid;
  logic [TagW-1:0] new_tag;
  logic [IdW-1:0] new_id;
  logic new_has_next;
  logic [TagW-1:0] new_next;
  logic load;
  logic pick_fire;
  logic pop_last;
  logic a_link;
  logic b_link;
  logic a_empty;
  logic b_empty;
  logic same_list;
  logic [TagW-1:0] a_tail;
  logic [TagW-1:0] b_tail;

  // Round-robin choice: the lowest set bit after the pointer, wrapping to the lowest of all. Both
  // halves go through one prefix OR tree, since a priority loop becomes a chain of 256 muxes.
  function automatic logic [NumTags-1:0] after_onehot(input logic [NumTags-1:0] bits,
                                                      input logic [NumTags-1:0] after);
    logic [2*NumTags-1:0] both;
    logic [2*NumTags-1:0] below;
    logic [2*NumTags-1:0] first;
    both  = {bits, bits & after};
    below = both << 1;
    for (int shift = 1; shift < 2 * NumTags; shift *= 2) below |= below << shift;
    first = both & ~below;
    return first[NumTags-1:0] | first[2*NumTags-1:NumTags];
  endfunction

  assign pick_valid_o = pick_valid_q;
  assign pick_tag_o = pick_tag_q;
  assign pick_id_o = pick_id_q;
  assign pick_fire = pick_valid_q && pick_ready_i;
  assign pop_last = pick_fire && !pick_has_next_q;

  // A list whose last tag leaves in this cycle takes an append as a new head.
  assign a_tail = tail_q[a_id_i];
  assign b_tail = tail_q[b_id_i];
  assign a_empty = !busy_q[a_id_i] || (pop_last && (pick_id_q == a_id_i));
  assign b_empty = !busy_q[b_id_i] || (pop_last && (pick_id_q == b_id_i));
  assign same_list = a_valid_i && b_valid_i && (a_id_i == b_id_i);

  // Linking behind a tail that leaves in this cycle is harmless, and keeps the fire out of the
  // next-pointer path.
  assign a_link = a_valid_i && busy_q[a_id_i];
  assign b_link = b_valid_i && !same_list && busy_q[b_id_i];

  // next state of the links
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      head_d[t] = head_q[t];
      has_next_d[t] = has_next_q[t];
      next_d[t] = next_q[t];

      // pick
      if (pick_fire && (pick_tag_q == TagW'(t))) begin
        head_d[t] = 1'b0;
        has_next_d[t] = 1'b0;
      end
      if (pick_fire && pick_has_next_q && (pick_next_q == TagW'(t))) head_d[t] = 1'b1;

      // appends behind a tail
      if (a_link && (a_tail == TagW'(t))) begin
        has_next_d[t] = 1'b1;
        next_d[t] = a_tag_i;
      end
      if (b_link && (b_tail == TagW'(t))) begin
        has_next_d[t] = 1'b1;
        next_d[t] = b_tag_i;
      end

      // new tags
      if (a_valid_i && (a_tag_i == TagW'(t))) begin
        head_d[t] = a_empty;
        has_next_d[t] = same_list;
        next_d[t] = b_tag_i;
      end
      if (b_valid_i && (b_tag_i == TagW'(t))) begin
        head_d[t] = !same_list && b_empty;
        has_next_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      has_next_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        id_q[t]   <= '0;
        next_q[t] <= '0;
      end
    end else begin
      head_q <= head_d;
      has_next_q <= has_next_d;
      for (int unsigned t = 0; t < NumTags; t++) begin
        next_q[t] <= next_d[t];
        if (a_valid_i && (a_tag_i == TagW'(t))) id_q[t] <= a_id_i;
        if (b_valid_i && (b_tag_i == TagW'(t))) id_q[t] <= b_id_i;
      end
    end
  end

  // per-ID tails
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int unsigned x = 0; x < NumIds; x++) tail_q[x] <= '0;
    end else begin
      for (int unsigned x = 0; x < NumIds; x++) begin
        if (pop_last && (pick_id_q == IdW'(x))) busy_q[x] <= 1'b0;
        if (a_valid_i && (a_id_i == IdW'(x))) begin
          busy_q[x] <= 1'b1;
          tail_q[x] <= a_tag_i;
        end
        if (b_valid_i && (b_id_i == IdW'(x))) begin
          busy_q[x] <= 1'b1;
          tail_q[x] <= b_tag_i;
        end
      end
    end
  end

  // Next pick
  // The candidates are the ready heads without the current pick, plus its successor, which
  // becomes a head when the pick leaves. They are used only when the pick leaves or is empty.
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      candidates[t] = head_q[t] && ready_i[t] && !(pick_valid_q && (pick_tag_q == TagW'(t)));
      if (pick_valid_q && pick_has_next_q && (pick_next_q == TagW'(t))) candidates[t] = ready_i[t];
    end
  end

  // The round-robin pointer is the last tag picked, and the mask of the tags above it is decoded
  // from that register. Registering the mask itself put a second prefix tree behind the pick.
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) rr_mask[t] = (TagW'(t) > rr_tag_q);
  end

  // The one-hot choice selects the new pick's ID and link directly.
  assign new_onehot = after_onehot(candidates, rr_mask);
  assign new_valid  = |candidates;

  hsk_onehot_index #(
      .Width(NumTags)
  ) u_new_index (
      .onehot_i(new_onehot),
      .index_o (new_tag)
  );

  assign load = !pick_valid_q || pick_fire;

  always_comb begin
    new_id = '0;
    new_has_next = 1'b0;
    new_next = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      new_id = new_id | ({IdW{new_onehot[t]}} & id_q[t]);
      new_has_next = new_has_next | (new_onehot[t] & has_next_d[t]);
      new_next = new_next | ({TagW{new_onehot[t]}} & next_d[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q <= '0;
      pick_id_q <= '0;
      pick_has_next_q <= 1'b0;
      pick_next_q <= '0;
      rr_tag_q <= TagW'(NumTags - 1);
    end else if (load) begin
      pick_valid_q <= new_valid;
      pick_tag_q <= new_tag;
      pick_id_q <= new_id;
      pick_has_next_q <= new_has_next;
      pick_next_q <= new_next;
      if (new_valid) rr_tag_q <= new_tag;
    end else begin
      pick_has_next_q <= has_next_d[pick_tag_q];
      pick_next_q <= next_d[pick_tag_q];
    end
  end

`ifndef SYNTHESIS
  // list membership, kept for the checks only
  logic [NumTags-1:0] listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      if (pick_fire) listed_q[pick_tag_o] <= 1'b0;
      if (a_valid_i) listed_q[a_tag_i] <= 1'b1;
      if (b_valid_i) listed_q[b_tag_i] <= 1'b1;
    end
  end

  a_append_a_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_valid_i |-> !listed_q[a_tag_i])
  else $error("hsk_complete_order: tag %0d appended while listed", a_tag_i);
  a_append_b_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> !listed_q[b_tag_i])
  else $error("hsk_complete_order: tag %0d appended while listed", b_tag_i);
  a_append_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_i && b_valid_i |-> a_tag_i != b_tag_i);
  a_tags_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!a_valid_i || int'(a_tag_i) < NumTags) && (!b_valid_i || int'(b_tag_i) < NumTags));
  a_pick_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_fire |-> listed_q[pick_tag_o]);
  a_pick_is_ready_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> head_q[pick_tag_q] && ready_i[pick_tag_q] && (id_q[pick_tag_q] == pick_id_q));
  a_pick_link_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> (pick_has_next_q == has_next_q[pick_tag_q])
      && (!pick_has_next_q || (pick_next_q == next_q[pick_tag_q])));
  a_pick_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q && !pick_ready_i |=> pick_valid_q && $stable(
      pick_tag_q
  ));

  for (genvar t = 0; t < NumTags; t++) begin : g_tag_checks
    a_head_listed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_q[t] |-> listed_q[t]);
    a_next_listed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        listed_q[t] && has_next_q[t] |-> listed_q[next_q[t]] && !head_q[next_q[t]]
        && (id_q[next_q[t]] == id_q[t]));
  end

  for (genvar x = 0; x < NumIds; x++) begin : g_id_checks
    a_tail_consistent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[x] |-> listed_q[tail_q[x]] && !has_next_q[tail_q[x]] && (id_q[tail_q[x]] == x));
  end

  // one head for every non-empty list
  a_heads_match_lists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(head_q) == $countones(busy_q));
`endif

endmodule
