`verilator_config
// Lint waivers for the shipped build, one reason each

// Count outputs of the shared FIFO and free-list cells are left open where a user has no use for them.
lint_off -rule PINCONNECTEMPTY

// The package holds encodings and widths for every unit and the testbench, and not every build uses all.
lint_off -rule UNUSEDPARAM -file "*/hsk_pkg.sv"

// Wire-format helpers take whole slots and offsets and use only the fields they decode.
lint_off -rule UNUSEDSIGNAL -file "*/hsk_pkg.sv"

// The FIFO range assertion compares against Depth, which is the full count range for power-of-two depths.
lint_off -rule CMPCONST -file "*/hsk_fifo.sv"
