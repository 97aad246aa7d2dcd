# Formal proofs, run from the repository root with `make formal`, JOBS tasks at a time

FORMAL_DIR     := formal
FORMAL_BUILD   ?= build/formal
# A task that has not decided by then counts as failed.
FORMAL_TIMEOUT ?= 900

FORMAL_TASKS := \
	hsk_target_hazard.wide \
	hsk_complete_order.wide \
	hsk_token_bucket.full \
	hsk_token_bucket.small \
	hsk_token_bucket.window \
	hsk_token_bucket.cover \
	hsk_rx_stream.prove \
	hsk_rx_stream.cover \
	hsk_rx_stream_ack.prove \
	hsk_rx_stream_ack.cover \
	hsk_tx_replay.pointers \
	hsk_tx_replay.lines \
	hsk_tx_replay.cover \
	hsk_tx_replay_buf.lines4 \
	hsk_tx_replay_buf.lines8 \
	hsk_tx_replay_buf.cover \
	hsk_complete_order.prove \
	hsk_complete_order.cover \
	hsk_target_hazard.prove \
	hsk_target_hazard.cover

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_TASKS)))

FORMAL_JOBS ?= $(or $(JOBS),1)

.PHONY: formal formal-tasks formal-force

# the tasks run in parallel, the slowest first
formal:
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-tasks

formal-tasks: $(FORMAL_RESULTS)
	@pass=$$(cat $^ | grep -c '^PASS'); fail=$$(cat $^ | grep -c -v '^PASS'); \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@if TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* \
	    $(FORMAL_DIR)/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	    > $(FORMAL_BUILD)/$*.log 2>&1; \
	then echo "PASS $*" > $@; else echo "FAIL $* (see $(FORMAL_BUILD)/$*.log)" > $@; fi
	@cat $@
