# Write hazard table: older overlapping writes always match, no entry lost or held twice
[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 4
wide: mode prove
wide: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
wide: smtbmc bitwuzla
cover: smtbmc yices

[script]
wide: read_slang -D FORMAL -D SYNTHESIS -G HazardSlots=16 --top hsk_target_hazard_formal hsk_pkg.sv hsk_target_hazard.sv hsk_target_hazard_props.sv hsk_target_hazard_bind.sv hsk_target_hazard_formal.sv
prove: read_slang -D FORMAL -D SYNTHESIS --top hsk_target_hazard_formal hsk_pkg.sv hsk_target_hazard.sv hsk_target_hazard_props.sv hsk_target_hazard_bind.sv hsk_target_hazard_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hsk_target_hazard_formal hsk_pkg.sv hsk_target_hazard.sv hsk_target_hazard_props.sv hsk_target_hazard_bind.sv hsk_target_hazard_formal.sv
prep -top hsk_target_hazard_formal

[files]
rtl/hsk_pkg.sv
rtl/hsk_target_hazard.sv
formal/hsk_target_hazard_props.sv
formal/hsk_target_hazard_bind.sv
formal/hsk_target_hazard_formal.sv
