formal/hsk_token_bucket_props.sv
formal/hsk_token_bucket_bind.sv
formal/hsk_rx_stream_props.sv
formal/hsk_rx_stream_bind.sv
formal/hsk_tx_replay_props.sv
formal/hsk_tx_replay_bind.sv
formal/hsk_tx_replay_buf_props.sv
formal/hsk_tx_replay_buf_bind.sv
formal/hsk_complete_order_props.sv
formal/hsk_complete_order_bind.sv
formal/hsk_target_hazard_props.sv
formal/hsk_target_hazard_bind.sv
formal/hsk_rx_stream_ack_props.sv
formal/hsk_rx_stream_ack_bind.sv
