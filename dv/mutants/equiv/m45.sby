# Row 45 of the mutant table against the RTL: equal outputs from a common power-up state
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hsk_rx_elem_miter hsk_pkg.sv hsk_rx_pkg.sv hsk_rx_elem.sv hsk_rx_elem_mutant.sv hsk_rx_elem_miter.sv
prep -top hsk_rx_elem_miter

[files]
rtl/hsk_pkg.sv
rtl/hsk_rx_pkg.sv
rtl/hsk_rx_elem.sv
build/mutants/equiv/hsk_rx_elem_mutant.sv
dv/mutants/equiv/hsk_rx_elem_miter.sv
