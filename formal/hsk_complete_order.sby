# Per-ID order lists: picks in append order per ID, nothing lost or picked twice
[tasks]
prove
bounded
cover

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 16
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
bounded: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal -G NumTags=2 -G TagW=1 hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
bounded: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
prep -top hsk_complete_order_formal

[files]
rtl/hsk_complete_order.sv
formal/hsk_complete_order_props.sv
formal/hsk_complete_order_bind.sv
formal/hsk_complete_order_formal.sv
