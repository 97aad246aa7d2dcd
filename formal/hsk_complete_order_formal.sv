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

endmodule
