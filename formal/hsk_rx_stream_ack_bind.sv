// Binds the stream properties into the stream module
bind hsk_rx_stream hsk_rx_stream_ack_props #(
    .NumPeers(NumPeers),
    .SeqW(SeqW)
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
    .ack_sent_valid_i,
    .ack_sent_peer_i,
    .expected_i(expected_view),
    .kind_i(kind_view),
    .pending_i(pending_view),
    .nak_sent_i(nak_sent_view),
    .busy_hold_i(busy_hold_view)
);
