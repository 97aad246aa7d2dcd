# Per-ID order lists: picks in append order per ID, nothing lost or picked twice
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal -G NumTags=3 -G TagW=2 hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
prep -top hsk_complete_order_formal

[files]
rtl/hsk_complete_order.sv
formal/hsk_complete_order_props.sv
formal/hsk_complete_order_bind.sv
formal/hsk_complete_order_formal.sv
