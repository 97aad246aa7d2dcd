// Per-ID ordered lists of tags with a round-robin pick among the ready list heads.
// Each AXI ID keeps a singly linked list of its tags in acceptance order, and only a list head
// may be picked. Picking a tag removes it and makes its successor the head in the same cycle, so
// one ID can be served on consecutive cycles. Two appends a cycle are taken (A ahead of B), and
// either may land in a list whose last tag is being picked.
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
    // tags whose response may go out once they head their list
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
  logic [NumTags-1:0] rr_mask_q;

  logic [NumTags-1:0] candidates;
  logic [NumTags-1:0] upper_candidates;
  logic pick_fire;
  logic pop_last;
  logic [IdW-1:0] pick_id;
  logic [TagW-1:0] pick_next;
  logic a_empty;
  logic b_empty;
  logic same_list;
  logic [TagW-1:0] a_tail;
  logic [TagW-1:0] b_tail;

  function automatic logic [TagW-1:0] lowest_set(input logic [NumTags-1:0] bits);
    logic [TagW-1:0] index;
    index = '0;
    for (int i = NumTags - 1; i >= 0; i--) begin
      if (bits[i]) index = TagW'(i);
    end
    return index;
  endfunction

  // The round-robin pointer is kept as a mask of the tags above the last pick.
  assign candidates = head_q & ready_i;
  assign upper_candidates = candidates & rr_mask_q;

  assign pick_valid_o = |candidates;
  assign pick_tag_o = (|upper_candidates) ? lowest_set(upper_candidates) : lowest_set(candidates);
  assign pick_id = id_q[pick_tag_o];
  assign pick_id_o = pick_id;
  assign pick_fire = pick_valid_o && pick_ready_i;
  assign pick_next = next_q[pick_tag_o];
  assign pop_last = pick_fire && !has_next_q[pick_tag_o];

  // A list whose last tag leaves in this cycle takes an append as a new head.
  assign a_tail = tail_q[a_id_i];
  assign b_tail = tail_q[b_id_i];
  assign a_empty = !busy_q[a_id_i] || (pop_last && (pick_id == a_id_i));
  assign b_empty = !busy_q[b_id_i] || (pop_last && (pick_id == b_id_i));
  assign same_list = a_valid_i && b_valid_i && (a_id_i == b_id_i);

  // per-tag links
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      has_next_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        id_q[t]   <= '0;
        next_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        // pick
        if (pick_fire && (pick_tag_o == TagW'(t))) begin
          head_q[t] <= 1'b0;
          has_next_q[t] <= 1'b0;
        end
        if (pick_fire && has_next_q[pick_tag_o] && (pick_next == TagW'(t))) head_q[t] <= 1'b1;

        // Linking behind a tail that leaves in this cycle is harmless, and keeps the pick out
        // of the next-pointer path.
        if (a_valid_i && busy_q[a_id_i] && (a_tail == TagW'(t))) begin
          has_next_q[t] <= 1'b1;
          next_q[t] <= a_tag_i;
        end
        if (b_valid_i && !same_list && busy_q[b_id_i] && (b_tail == TagW'(t))) begin
          has_next_q[t] <= 1'b1;
          next_q[t] <= b_tag_i;
        end

        // new tags
        if (a_valid_i && (a_tag_i == TagW'(t))) begin
          id_q[t] <= a_id_i;
          head_q[t] <= a_empty;
          has_next_q[t] <= same_list;
          next_q[t] <= b_tag_i;
        end
        if (b_valid_i && (b_tag_i == TagW'(t))) begin
          id_q[t] <= b_id_i;
          head_q[t] <= !same_list && b_empty;
          has_next_q[t] <= 1'b0;
        end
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
        if (pop_last && (pick_id == IdW'(x))) busy_q[x] <= 1'b0;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_mask_q <= '1;
    end else if (pick_fire) begin
      for (int unsigned t = 0; t < NumTags; t++) rr_mask_q[t] <= (TagW'(t) > pick_tag_o);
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
