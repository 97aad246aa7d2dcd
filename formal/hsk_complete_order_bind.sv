// Attach the order list properties to every instance
bind hsk_complete_order hsk_complete_order_props #(
    .NumTags(NumTags),
    .TagW   (TagW),
    .NumIds (NumIds),
    .IdW    (IdW)
) u_props (
    .clk_i,
    .rst_ni,
    .a_valid_i,
    .a_id_i,
    .a_tag_i,
    .b_valid_i,
    .b_id_i,
    .b_tag_i,
    .ready_i,
    .pick_valid_o,
    .pick_ready_i,
    .pick_tag_o,
    .pick_id_o
);
