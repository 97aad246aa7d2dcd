# Per-ID order lists: picks in append order per ID, nothing lost or picked twice
[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 6
wide: mode prove
wide: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
wide: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal -G NumTags=4 -G TagW=2 hsk_onehot_index.sv hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
wide: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal -G NumTags=5 -G TagW=3 hsk_onehot_index.sv hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hsk_complete_order_formal hsk_onehot_index.sv hsk_complete_order.sv hsk_complete_order_props.sv hsk_complete_order_bind.sv hsk_complete_order_formal.sv
prep -top hsk_complete_order_formal

[files]
rtl/hsk_onehot_index.sv
rtl/hsk_complete_order.sv
formal/hsk_complete_order_props.sv
formal/hsk_complete_order_bind.sv
formal/hsk_complete_order_formal.sv
