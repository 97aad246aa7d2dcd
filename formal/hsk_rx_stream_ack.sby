# Receive stream acknowledgements, NAK and BUSY at two peers with 3-bit sequence numbers
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top hsk_rx_stream_ack_formal hsk_pkg.sv hsk_rx_stream.sv hsk_rx_stream_ack_props.sv hsk_rx_stream_ack_bind.sv hsk_rx_stream_ack_formal.sv
prep -top hsk_rx_stream_ack_formal

[files]
rtl/hsk_pkg.sv
rtl/hsk_rx_stream.sv
formal/hsk_rx_stream_ack_props.sv
formal/hsk_rx_stream_ack_bind.sv
formal/hsk_rx_stream_ack_formal.sv
