# Replay free list: no line lost or held twice
[tasks]
lines4
lines8
cover

[options]
lines4: mode prove
lines8: mode bmc
lines8: depth 12
cover: mode cover
cover: depth 12

[engines]
lines4: abc pdr
lines8: smtbmc yices
cover: smtbmc yices

[script]
lines4: read_slang -D FORMAL -D SYNTHESIS --top hsk_tx_replay_buf_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay_buf.sv hsk_tx_replay_buf_props.sv hsk_tx_replay_buf_bind.sv hsk_tx_replay_buf_formal.sv
lines8: read_slang -D FORMAL -D SYNTHESIS -G ReplayLines=8 --top hsk_tx_replay_buf_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay_buf.sv hsk_tx_replay_buf_props.sv hsk_tx_replay_buf_bind.sv hsk_tx_replay_buf_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hsk_tx_replay_buf_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay_buf.sv hsk_tx_replay_buf_props.sv hsk_tx_replay_buf_bind.sv hsk_tx_replay_buf_formal.sv
prep -top hsk_tx_replay_buf_formal

[files]
rtl/hsk_pkg.sv
formal/hsk_ram_1p_free.sv
rtl/hsk_tx_replay_buf.sv
formal/hsk_tx_replay_buf_props.sv
formal/hsk_tx_replay_buf_bind.sv
formal/hsk_tx_replay_buf_formal.sv
