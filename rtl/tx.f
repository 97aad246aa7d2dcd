rtl/hsk_tx_arb.sv
rtl/hsk_tx_ctrl.sv
rtl/hsk_tx_ack.sv
rtl/hsk_tx_fetch.sv
rtl/hsk_tx_pack.sv
rtl/hsk_tx_out.sv
rtl/hsk_tx_replay.sv
rtl/hsk_tx_replay_buf.sv
rtl/hsk_tx_session.sv
rtl/hsk_tx.sv
