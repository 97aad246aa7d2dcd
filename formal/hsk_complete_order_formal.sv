// Proof harness for the per-ID order lists
module hsk_complete_order_formal #(
    parameter int unsigned NumTags = 4,
    parameter int unsigned TagW    = 2,
    parameter int unsigned NumIds  = 2,
    parameter int unsigned IdW     = 1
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
    input logic               pick_ready_i
);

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

  logic pick_valid;
  logic [TagW-1:0] pick_tag;
  logic [IdW-1:0] pick_id;

  // Complete appends a tag only while it is out of every list, and two distinct tags at most.
  // A listed tag's ready bit never falls before the tag is picked.
  logic [NumTags-1:0] listed_q;
  logic [NumTags-1:0] kept_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      kept_ready_q <= '0;
    end else begin
      kept_ready_q <= ready_i;
      if (pick_valid && pick_ready_i) begin
        listed_q[pick_tag] <= 1'b0;
        kept_ready_q[pick_tag] <= 1'b0;
      end
      if (a_valid_i) listed_q[a_tag_i] <= 1'b1;
      if (b_valid_i) listed_q[b_tag_i] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!a_valid_i || !listed_q[a_tag_i]);
      assume (!b_valid_i || !listed_q[b_tag_i]);
      assume (!(a_valid_i && b_valid_i) || a_tag_i != b_tag_i);
      assume (!a_valid_i || int'(a_tag_i) < NumTags);
      assume (!b_valid_i || int'(b_tag_i) < NumTags);
      assume ((listed_q & kept_ready_q & ~ready_i) == '0);
    end
  end

  hsk_complete_order #(
      .NumTags(NumTags),
      .TagW   (TagW),
      .NumIds (NumIds),
      .IdW    (IdW)
  ) u_order (
      .clk_i,
      .rst_ni,
      .a_valid_i,
      .a_id_i,
      .a_tag_i,
      .b_valid_i,
      .b_id_i,
      .b_tag_i,
      .ready_i,
      .pick_valid_o(pick_valid),
      .pick_ready_i,
      .pick_tag_o  (pick_tag),
      .pick_id_o   (pick_id)
  );

  // Induction helpers: the lists hold what the property module recorded at the ports. Each listed
  // tag links to the next younger tag of its ID, the heads are the oldest tags, and the tails and
  // the registered pick match the lists.
  logic [NumTags-1:0] listed;
  logic [NumTags-1:0] oldest;
  logic [NumTags-1:0] younger_listed;

  assign listed = u_order.u_props.listed_q;
  assign oldest = u_order.u_props.oldest;

  function automatic logic same_id(input int unsigned t, input int unsigned u);
    return u_order.u_props.id_q[t] == u_order.u_props.id_q[u];
  endfunction

  // u came before t
  function automatic logic older(input int unsigned u, input int unsigned t);
    return u_order.u_props.before_q[t][u];
  endfunction

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      younger_listed[t] = 1'b0;
      for (int u = 0; u < NumTags; u++) begin
        if (listed[u] && u != t && same_id(t, u) && older(t, u)) younger_listed[t] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (listed == listed_q);
      assert (u_order.head_q == oldest);
      for (int t = 0; t < NumTags; t++) begin
        if (listed[t]) begin
          assert (u_order.id_q[t] == u_order.u_props.id_q[t]);
          assert (!older(t, t));
          assert (u_order.has_next_q[t] == younger_listed[t]);
          for (int u = 0; u < NumTags; u++) begin
            if (older(u, t)) assert (listed[u]);
            if (listed[u] && u != t && same_id(t, u)) assert (older(t, u) != older(u, t));
            for (int w = 0; w < NumTags; w++) begin
              logic chain;
              chain = listed[u] && listed[w] && older(w, u) && older(u, t);
              if (chain && same_id(t, u) && same_id(t, w)) assert (older(w, t));
            end
          end
          if (u_order.has_next_q[t]) begin
            assert (int'(u_order.next_q[t]) < NumTags);
            assert (listed[u_order.next_q[t]]);
            assert (same_id(t, u_order.next_q[t]));
            assert (older(t, u_order.next_q[t]));
            for (int w = 0; w < NumTags; w++) begin
              if (listed[w] && same_id(t, w)) begin
                assert (!(older(t, w) && older(w, u_order.next_q[t])));
              end
            end
          end
        end
      end
      for (int x = 0; x < NumIds; x++) begin
        logic any;
        any = 1'b0;
        for (int t = 0; t < NumTags; t++) begin
          if (listed[t] && u_order.u_props.id_q[t] == IdW'(x)) any = 1'b1;
        end
        assert (u_order.busy_q[x] == any);
        if (u_order.busy_q[x]) begin
          assert (int'(u_order.tail_q[x]) < NumTags);
          assert (listed[u_order.tail_q[x]]);
          assert (u_order.u_props.id_q[u_order.tail_q[x]] == IdW'(x));
          assert (!younger_listed[u_order.tail_q[x]]);
        end
      end
      if (u_order.pick_valid_q) begin
        assert (int'(u_order.pick_tag_q) < NumTags);
        assert (listed[u_order.pick_tag_q]);
        assert (oldest[u_order.pick_tag_q]);
        assert (kept_ready_q[u_order.pick_tag_q]);
        assert (u_order.pick_id_q == u_order.u_props.id_q[u_order.pick_tag_q]);
        assert (u_order.pick_has_next_q == u_order.has_next_q[u_order.pick_tag_q]);
        if (u_order.pick_has_next_q) begin
          assert (int'(u_order.pick_next_q) < NumTags);
          assert (u_order.pick_next_q == u_order.next_q[u_order.pick_tag_q]);
        end
      end
    end
  end

endmodule
