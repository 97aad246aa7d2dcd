# Whole-block synthesis and timing (make synth)

FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR ?= build/synth
# a unit name synthesizes that unit alone
SYNTH_TOP ?= hsk_top

export FLOW_HOME

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp gatesyn tools/synth.tcl $(SYNTH_DIR) $(SYNTH_TOP) > $(SYNTH_DIR)/synth.log 2>&1 || \
		{ tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -q '^#### end' $(SYNTH_DIR)/synth.log || { echo "synth: reports incomplete"; exit 1; }
	@grep -E '^Note: \[FLOW-04[06]\]' $(SYNTH_DIR)/synth.log || true
	@sed -n '/^#### results/,/^#### cells/p' $(SYNTH_DIR)/synth.log | grep -v '^####'

# Input-to-output paths of one unit (make io-paths IO_UNIT=hsk_guard)
IO_UNIT ?= hsk_guard

.PHONY: io-paths
io-paths:
	@mkdir -p build/io_paths
	TMPDIR=/tmp gatesyn tools/io_paths.tcl build/io_paths $(IO_UNIT) \
		> build/io_paths/$(IO_UNIT).log 2>&1 || { tail -30 build/io_paths/$(IO_UNIT).log; exit 1; }
	@sed -n '/^#### endpoints/,/^#### paths/p' build/io_paths/$(IO_UNIT).log | grep -v '^####'
