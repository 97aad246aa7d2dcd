// Attach the acknowledgement properties to every receive stream block
bind hsk_rx_stream hsk_rx_stream_ack_props #(
    .NumPeers(NumPeers),
    .SeqW    (SeqW)
) u_ack_props (
    .clk_i,
    .rst_ni,
    .check_peer_i,
    .check_rsp_i,
    .check_seq_i,
    .check_take_o,
    .end_valid_i,
    .end_peer_i,
    .end_seq_i,
    .end_intact_i,
    .end_refused_i,
    .reset_i,
    .stream_i(stream_q)
);
