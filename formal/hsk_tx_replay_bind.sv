// Attach the replay pointer properties to every replay control block
bind hsk_tx_replay hsk_tx_replay_props #(
    .NumPeers (NumPeers),
    .SeqW     (SeqW),
    .NumLines (NumLines),
    .FrameCntW(FrameCntW)
) u_props (
    .clk_i,
    .rst_ni,
    .start_valid_i,
    .start_stream_i,
    .beat_valid_i,
    .beat_last_i,
    .ack_in_valid_i,
    .ack_in_i,
    .restart_valid_i,
    .restart_peer_i,
    .seq_q,
    .unacked_q
);
