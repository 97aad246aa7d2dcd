# Replay pointers and lines at two peers with 3-bit sequence numbers
[tasks]
pointers
lines
cover

[options]
pointers: mode prove
lines: mode bmc
lines: depth 8
cover: mode cover
cover: depth 16

[engines]
pointers: abc pdr
lines: smtbmc yices
cover: smtbmc yices

[script]
pointers: read_slang -D FORMAL -D SYNTHESIS -D HSK_FORMAL_POINTERS --top hsk_tx_replay_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay.sv hsk_tx_replay_buf.sv hsk_tx_replay_props.sv hsk_tx_replay_bind.sv hsk_tx_replay_formal.sv
lines: read_slang -D FORMAL -D SYNTHESIS -G ReplayLines=4 --top hsk_tx_replay_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay.sv hsk_tx_replay_buf.sv hsk_tx_replay_props.sv hsk_tx_replay_bind.sv hsk_tx_replay_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G ReplayLines=4 --top hsk_tx_replay_formal hsk_pkg.sv hsk_ram_1p_free.sv hsk_tx_replay.sv hsk_tx_replay_buf.sv hsk_tx_replay_props.sv hsk_tx_replay_bind.sv hsk_tx_replay_formal.sv
prep -top hsk_tx_replay_formal

[files]
rtl/hsk_pkg.sv
formal/hsk_ram_1p_free.sv
rtl/hsk_tx_replay.sv
rtl/hsk_tx_replay_buf.sv
formal/hsk_tx_replay_props.sv
formal/hsk_tx_replay_bind.sv
formal/hsk_tx_replay_formal.sv
