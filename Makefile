# Hornshark-SUL build, lint, tests and checks
SHELL := /bin/bash

TOP      := hsk_top
RTL_LIST := rtl/hsk.f
BUILD    := build
JOBS     ?= $(shell nproc)
TEST_TIMEOUT ?= 1800

# top-level testbench; a unit testbench has dv/unit/<unit>/tests.list, tb_<unit>.f and top tb_<unit>
TB_LIST  := dv/tests/tests.list
TB_FILES := dv/tb.f
TB_TOP   := hsk_tb
KNOWN    := dv/tests/known_issues.list
DURATIONS := dv/tests/durations.txt
UNITS    := target tx rx complete guard

include tools/tools.mk
-include formal/formal.mk
-include dv/coverage/coverage.mk

.DEFAULT_GOAL := ci
.PHONY: ci tools-check lint lint-verilator lint-slang test long elab model mutants clean

ci: lint test elab coverage formal mutants

tools-check:
	@for tool in $(TEAM_TOOLS) verilator slang; do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done

# lint

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_LIST)

lint-slang:
	slang --top $(TOP) -f $(RTL_LIST)

# tests

test:
	@test -f $(TB_LIST) || { echo "no test list $(TB_LIST)"; exit 1; }
	@rm -rf $(BUILD)/test/*/summary; status=0; \
	$(RUN_TESTS) -j $(JOBS) -s $(TEST_TIMEOUT) -k $(KNOWN) -T $(DURATIONS) -o $(BUILD)/test/top \
	  -f $(TB_FILES) -t $(TB_TOP) -m $(TOP) $(TB_LIST) || status=1; \
	for unit in $(UNITS); do \
	  $(RUN_TESTS) -j $(JOBS) -s $(TEST_TIMEOUT) -k $(KNOWN) -T $(DURATIONS) -o $(BUILD)/test/$$unit \
	    -f dv/unit/$$unit/tb_$$unit.f -t tb_$$unit -m hsk_$$unit dv/unit/$$unit/tests.list \
	    || status=1; \
	done; \
	cat $(BUILD)/test/*/summary | awk '{ p += $$1; f += $$3 } END { print p " passed, " f " failed" }'; \
	exit $$status

# long measurements, outside CI

LONG_LIST := dv/tests/long.list

long:
	$(RUN_TESTS) -j $(JOBS) -s 7200 -k $(KNOWN) -T $(DURATIONS) -o $(BUILD)/test/long \
	  -f $(TB_FILES) -t $(TB_TOP) -m $(TOP) $(LONG_LIST)

# elaboration: no latch, combinational loop, undriven or multiply driven net

elab:
	@mkdir -p $(BUILD)/elab
	@$(ELAB) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@grep -E '$(ELAB_FINDING)' $(BUILD)/elab/elab.log \
	  | grep -v -E -f <(grep -v '^#' $(ELAB_WAIVERS) | cut -f1 | grep .) > $(BUILD)/elab/findings.txt \
	  || true
	@if [ -s $(BUILD)/elab/findings.txt ]; then cat $(BUILD)/elab/findings.txt; \
	  echo "elab: $$(wc -l < $(BUILD)/elab/findings.txt) findings"; exit 1; fi
	@echo "elab: clean"

# protocol models, outside CI

MODEL_TIMED := TIMED=true CHAN=2 RESETS=0 DOWNS=0 LOSSES=0 DUPS=0 BUSYS=0 RST_N=8

model:
	model/run.sh gbn_busy gbn_link RESETS=0 DOWNS=0 LOSSES=1
	model/run.sh gbn_busy gbn_sessions CHAN=1 MSGS_A=2 LOSSES=1 DUPS=0 BUSYS=0
	model/run.sh gbn_busy alias_a $(MODEL_TIMED) MSGS_A=1 DOWNS=4 DOWNS_AT=0 HOLDS=1
	model/run.sh gbn_busy alias_b $(MODEL_TIMED) MSGS_A=1 DOWNS=8 DOWNS_AT=1 HOLDS=1 EPOCHS=10
	model/run.sh gbn_busy recover $(MODEL_TIMED) MSGS_A=2 MSGS_B=1 RESETS=1
	model/run.sh gbn_busy gbn_overrun RESETS=0 DOWNS=0 LOSSES=1 BUSYS=0 OVERRUNS=2
	model/run.sh gbn_busy overrun_timed $(MODEL_TIMED) MSGS_A=3 MSGS_B=3 OVERRUNS=4
	model/run.sh rx_pipeline rx_requests RSP_FRAMES=false
	model/run.sh rx_pipeline rx_responses REQ_FRAMES=false
	model/run.sh rx_pipeline rx_classes PEERS=1

# one-line RTL faults against the tests that should catch them

MUTANT_TIMEOUT ?= 900

mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

clean:
	rm -rf $(BUILD)
