# Layout of each unit under the stock flow (make pnr), outside CI

PNR_ALL    := hsk_ingress hsk_shaper hsk_tx hsk_rx hsk_guard hsk_target hsk_complete hsk_csr
PNR_UNITS  ?= $(PNR_ALL)
PNR_DIR    ?= $(BUILD)/pnr
PNR_CORES  ?= $(shell nproc)
PNR_SDC    := syn/layout/hsk_layout.sdc
PNR_CONFIG := $(CURDIR)/syn/layout/config.mk
LAYPNR     := $(shell command -v laypnr)
# the tree a layout or proof was made from, as the shell expands it in the recipe
PNR_TREE   = $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn tools || echo ' with local changes')

# laypnr's tree builder shortens the branches to sinks fed from input ports when the minimum input
# delay is below its latency, which gave ingress, target and complete 300 ps of skew and tens of
# thousands of hold buffers. A skew limit keeps the tree balanced (ingress: 9.5 ps in place of
# 221 ps) and also lowers its latency.
PNR_CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 40

.PHONY: pnr pnr-check pnr-credit $(addprefix pnr-,$(PNR_ALL)) $(addprefix pnr-proof-,$(PNR_ALL))

# Every unit named is laid out even when another one fails, so that one run gives every result.
# The run then fails unless all eight units have a passing layout and the input credit holds.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-check:
	@status=0; \
	for unit in $(PNR_ALL); do \
	  result=$$(cat $(PNR_DIR)/$$unit/result 2> /dev/null || echo "no result"); \
	  tree=$$(cat $(PNR_DIR)/$$unit/commit 2> /dev/null || echo "no layout"); \
	  printf '%-14s layout %-9s (%s)\n' $$unit "$$result" "$$tree"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-credit || status=1; \
	echo "pnr: $$( [ $$status = 0 ] && echo PASS || echo FAIL)"; \
	exit $$status

pnr-credit:
	python3 syn/layout/check_reports.py --credit $(PNR_DIR) $(PNR_ALL)

$(addprefix pnr-,$(PNR_ALL)): pnr-%:
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@rm -rf $(addprefix $(PNR_DIR)/$*/,synth logs objects reports results eqcheck result)
	@mkdir -p $(PNR_DIR)/$*/synth
	@date +%s > $(PNR_DIR)/$*/start_time
	@echo "$(PNR_TREE)" \
		> $(PNR_DIR)/$*/commit

	LAYOUT_UNIT=$* TMPDIR=/tmp gatesyn tools/pnr_synth.tcl $(PNR_DIR)/$*/synth $* $(PNR_SDC) \
		> $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -30 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@grep -q '^#### end' $(PNR_DIR)/$*/synth/synth.log || { echo "pnr: synthesis of $* incomplete"; exit 1; }
	@# gatesyn only warns on an SDC line that it cannot run, which would leave ports untimed
	@! grep 'SDC-002' $(PNR_DIR)/$*/synth/synth.log || { echo "pnr: constraints of $* not read whole"; exit 1; }

	$(MAKE) --no-keep-going -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) LAYOUT_UNIT=$* \
		LAYOUT_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$*.v) \
		WORK_HOME=$(abspath $(PNR_DIR)/$*) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
		CTS_ARGS="$(PNR_CTS_ARGS)" \
		> $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }

	@# The proof runs even when the reports fail, so that every unit gets all of its results
	@status=0; \
	python3 syn/layout/check_reports.py $(PNR_DIR)/$* $* || status=1; \
	tools/pnr_eqcheck.sh $(PNR_DIR)/$* $* $(PNR_CORES) && echo "$*: routed netlist proved equal to the RTL" \
	  || { echo "$*: equivalence FAIL"; status=1; }; \
	echo "$*: wall time $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start_time) )) s"; \
	[ $$status = 0 ] && echo PASS > $(PNR_DIR)/$*/result || echo FAIL > $(PNR_DIR)/$*/result; \
	exit $$status

# Proof of the unit's synthesized netlist alone, without a layout, in $(PNR_DIR)/proof/<unit>
$(addprefix pnr-proof-,$(PNR_ALL)): pnr-proof-%:
	@rm -rf $(PNR_DIR)/proof/$*
	@mkdir -p $(PNR_DIR)/proof/$*/synth
	@echo "$(PNR_TREE)" \
		> $(PNR_DIR)/proof/$*/commit

	LAYOUT_UNIT=$* TMPDIR=/tmp gatesyn tools/pnr_synth.tcl $(PNR_DIR)/proof/$*/synth $* $(PNR_SDC) \
		> $(PNR_DIR)/proof/$*/synth/synth.log 2>&1 || { tail -30 $(PNR_DIR)/proof/$*/synth/synth.log; exit 1; }
	@grep -q '^#### end' $(PNR_DIR)/proof/$*/synth/synth.log || { echo "pnr: synthesis of $* incomplete"; exit 1; }
	@! grep 'SDC-002' $(PNR_DIR)/proof/$*/synth/synth.log || { echo "pnr: constraints of $* not read whole"; exit 1; }

	tools/pnr_eqcheck.sh $(PNR_DIR)/proof/$* $* $(PNR_CORES) $(PNR_DIR)/proof/$*/synth/$*.v
