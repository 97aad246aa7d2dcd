rtl/hsk_tx_fetch.sv
rtl/hsk_tx_pack.sv
rtl/hsk_tx_replay.sv
rtl/hsk_tx_replay_buf.sv
rtl/hsk_tx.sv
