# Whole-block synthesis and timing (make synth)

FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR ?= build/synth
SYNTH_THREADS ?= 4
# a unit name synthesizes that unit alone
SYNTH_TOP ?= hsk_top

export FLOW_HOME SYNTH_THREADS

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "tree $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn tools || echo ' with local changes')" \
		| tee $(SYNTH_DIR)/tree.txt
	TMPDIR=/tmp gatesyn tools/synth.tcl $(SYNTH_DIR) $(SYNTH_TOP) > $(SYNTH_DIR)/synth.log 2>&1 || \
		{ tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -q '^#### end' $(SYNTH_DIR)/synth.log || { echo "synth: reports incomplete"; exit 1; }
	@# gatesyn only warns on an SDC line that it cannot run, which would leave ports untimed
	@! grep 'SDC-002' $(SYNTH_DIR)/synth.log || { echo "synth: constraints not read whole"; exit 1; }
	@grep -E '^Note: \[FLOW-04[06]\]' $(SYNTH_DIR)/synth.log || true
	@sed -n '/^#### results/,/^#### cells/p' $(SYNTH_DIR)/synth.log | grep -v '^####'
	@awk '/^#### worst path to/ { unit = $$NF } /^Endpoint/ && unit { sub(/,$$/, "", $$2); \
		printf "worst slack %-8s %10s ps  %s\n", unit, $$NF, $$2; unit = "" }' $(SYNTH_DIR)/synth.log
	@awk '/^#### worst path from rst_ni/ { on = 1 } on && /^Endpoint/ { sub(/,$$/, "", $$2); \
		printf "worst slack %-8s %10s ps  %s\n", "rst_ni", $$NF, $$2; exit }' $(SYNTH_DIR)/synth.log
	@# Two runs of one tree give the same netlist, so this sum tells runs of different trees apart
	@echo "netlist sha256 $$(grep -v 'generated-by' $(SYNTH_DIR)/$(SYNTH_TOP).v | sha256sum | cut -c1-16)" \
		| tee -a $(SYNTH_DIR)/tree.txt

# Input-to-output paths of one unit (make io-paths IO_UNIT=hsk_guard)
IO_UNIT ?= hsk_guard

.PHONY: io-paths
io-paths:
	@mkdir -p build/io_paths
	LAYOUT_UNIT=$(IO_UNIT) TMPDIR=/tmp gatesyn tools/io_paths.tcl build/io_paths $(IO_UNIT) \
		> build/io_paths/$(IO_UNIT).log 2>&1 || { tail -30 build/io_paths/$(IO_UNIT).log; exit 1; }
	@sed -n '/^#### endpoints/,/^#### paths/p' build/io_paths/$(IO_UNIT).log | grep -v '^####'
