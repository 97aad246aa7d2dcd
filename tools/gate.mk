# Gate-level checks on the whole-block netlist of make synth (make gate), outside CI

GATE_NETLIST ?= $(SYNTH_DIR)/hsk_top.v
GATE_DIR     ?= $(BUILD)/gate
GATE_TIMEOUT ?= 3600
# nodes of the top-level testbench that run as the netlist, one bit each
GATE_NODES   ?= 7
# test names to run from both lists, all when empty
GATE_TESTS   ?=
# how +init=random starts the netlist: tables (four states, random cell flops) or two-state
GATE_RANDOM  ?= tables
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_GROUPS  := AO INVBUF OA SEQ SIMPLE

.PHONY: gate
gate:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@for group in $(GATE_GROUPS); do \
	  ls $(GATE_CELLS)/asap7sc7p5t_$${group}_RVT_TT_*.v > /dev/null 2>&1 \
	    || { echo "gate: no $$group cell models in $(GATE_CELLS)"; exit 1; }; \
	done
	@test -f $(GATE_CELLS)/empty.v || { echo "gate: no $(GATE_CELLS)/empty.v"; exit 1; }
	@mkdir -p $(GATE_DIR)

	@# The netlist's own modules get a prefix, so that RTL nodes can sit beside it.
	@modules=$$(sed -n -E 's/^module ([A-Za-z0-9_]+)\(.*/\1/p' $(GATE_NETLIST) | paste -sd '|'); \
	test -n "$$modules" || { echo "gate: no module in $(GATE_NETLIST)"; exit 1; }; \
	sed -E "s/^(module |  )($$modules)([ (])/\1gate_\2\3/" $(GATE_NETLIST) > $(GATE_DIR)/hsk_top_netlist.v
	@grep -q '^module gate_hsk_top(' $(GATE_DIR)/hsk_top_netlist.v \
	  || { echo "gate: no hsk_top in $(GATE_NETLIST)"; exit 1; }
	@{ echo "netlist $(GATE_NETLIST) of $$(date -r $(GATE_NETLIST) '+%F %T')"; \
	  if [ -f $(dir $(GATE_NETLIST))tree.txt ]; then echo "netlist of $$(head -1 $(dir $(GATE_NETLIST))tree.txt)"; \
	  else echo "netlist of an unrecorded tree"; fi; \
	  echo "testbench tree $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- dv || echo ' with changes')"; \
	} | tee $(GATE_DIR)/netlist.txt

	@# The kit's cell models run without their timing, so the simulation has zero delay.
	@{ echo -nospecify; echo --timescale 1ns/1ps; \
	  for file in $(GATE_CELLS)/asap7sc7p5t_*_RVT_TT_*.v $(GATE_CELLS)/empty.v; do echo "-v $$file"; done; \
	  echo $(GATE_DIR)/hsk_top_netlist.v; } > $(GATE_DIR)/netlist.f
	@{ cat $(GATE_DIR)/netlist.f; echo -f dv/gate/reset_tb.f; } > $(GATE_DIR)/reset.f
	@{ cat $(GATE_DIR)/netlist.f; echo +define+HSK_GATE_NODES=$(GATE_NODES); \
	  echo -f dv/gate/node_tb.f; } > $(GATE_DIR)/top.f

	@# A list none of whose tests GATE_TESTS names is left out, but some test must run.
	@status=0; ran=0; \
	for list in reset top; do \
	  if [ -n "$(GATE_TESTS)" ] && ! awk -v want=" $(GATE_TESTS) " \
	    '$$1 !~ /^#/ && index(want, " " $$1 " ") { found = 1 } END { exit !found }' \
	    dv/gate/$${list}_tests.list; then continue; fi; \
	  if [ $$list = reset ]; then top=hsk_gate_reset_tb; else top=hsk_tb; fi; \
	  ran=1; \
	  $(RUN_TESTS) -j 1 -s $(GATE_TIMEOUT) -r $(GATE_RANDOM) -o $(GATE_DIR)/$$list \
	    -f $(GATE_DIR)/$$list.f -t $$top -m gate_hsk_top dv/gate/$${list}_tests.list $(GATE_TESTS) \
	    || status=1; \
	done; \
	[ $$ran = 1 ] || { echo "gate: GATE_TESTS names no test of dv/gate"; exit 1; }; \
	exit $$status
