// Attach the hazard table properties to every instance
bind hsk_target_hazard hsk_target_hazard_props #(
    .Entries(Entries),
    .PeerW  (hsk_pkg::PeerW),
    .BlockW (BlockW),
    .SeqW   (SeqW)
) u_props (
    .clk_i,
    .rst_ni,
    .insert_i,
    .insert_src_i,
    .insert_block_i,
    .insert_lines_i,
    .insert_seq_i,
    .next_idx_o,
    .next_valid_o,
    .free_i,
    .query_src_i,
    .query_block_i,
    .query_lines_i,
    .query_mark_i,
    .query_match_o,
    .free_count_o
);
