// Attach the free list properties to every replay buffer
bind hsk_tx_replay_buf hsk_tx_replay_buf_props #(
    .NumLines(NumLines)
) u_free_props (
    .clk_i,
    .rst_ni,
    .alloc_valid_i,
    .alloc_line_o,
    .free_valid_i,
    .free_line_i,
    .free_count_o
);
