# Protocol models

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
THREADS := 4
BUILD := ../build/model

# Runs: the model file and the constants changed from its defaults
RUNS := cell_flow cell_flow_flush tail_pipeline tail_pipeline_flush
MODEL_cell_flow := cell_flow
MODEL_cell_flow_flush := cell_flow
SET_cell_flow_flush := PAGES=1 FLUSHES=1 READ_ERRORS=0
MODEL_tail_pipeline := tail_pipeline
MODEL_tail_pipeline_flush := tail_pipeline
SET_tail_pipeline_flush := QUEUE_CELLS=3 FLUSHES=1

# The cell-flow model ends in drained states, so a state without an enabled
# rule is a deadlock. The pipeline model idles by clocking, so a state whose
# every cycle leads back to itself is one.
DEADLOCK_cell_flow := stuck
DEADLOCK_tail_pipeline := stuttering

# Known-bad rules: run name, model, constants, error the checker must report
# (underscores stand for spaces)
COUNTEREXAMPLES := \
  claim_frees_on_response:cell_flow:CLAIM_OWNS_SLOTS=false:tail_slot_free_or_owned \
  writeback_under_credit:cell_flow:WRITEBACK_NEEDS_NO_CREDIT=false:cell_leaves_out_of_order \
  page_release_at_consume:cell_flow:PAGE_RELEASE_AFTER_READS=false:write_to_a_block_with_a_read_outstanding \
  forward_write_stage_only:tail_pipeline:FORWARD_RETIRED=0:forwarded_state_differs_from_the_reference \
  flush_hold_short:tail_pipeline:FLUSHES=1,FLUSH_HOLD=1:flush_detach_with_an_operation_in_flight \
  pipeline_writeback_under_credit:tail_pipeline:WRITEBACK_NEEDS_NO_CREDIT=false:out_of_order

.PHONY: all tools counterexamples clean $(RUNS)

all: $(RUNS)
	@echo "model: all runs passed"

# Fail early on a missing tool
tools:
	@command -v $(RUMUR) >/dev/null || { echo "error: rumur not found on PATH, install it with: apt-get install rumur"; exit 1; }
	@command -v $(CC) >/dev/null || { echo "error: C compiler $(CC) not found on PATH"; exit 1; }

# Configure, generate, compile and check one run
$(RUNS): %: tools
	@mkdir -p $(BUILD)
	@./configure.sh $(MODEL_$@).m $(BUILD)/$@.m $(SET_$@)
	@echo "model: $@ generating C with rumur"
	$(RUMUR) --quiet --threads $(THREADS) --deadlock-detection $(DEADLOCK_$(MODEL_$@)) --output $(BUILD)/$@.c $(BUILD)/$@.m
	@echo "model: $@ compiling"
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@./check.sh $(BUILD)/$@ $(BUILD)/$@.log

# Restore each rule that a model replaced and check that the checker still
# rejects it. One thread gives the shortest trace.
counterexamples: tools
	@mkdir -p $(BUILD)
	@failed=""; \
	for case in $(COUNTEREXAMPLES); do \
	  IFS=: read -r run model settings expected <<< "$$case"; \
	  ./configure.sh $$model.m $(BUILD)/$$run.m $${settings//,/ }; \
	  deadlock=$(DEADLOCK_cell_flow); \
	  if [ $$model = tail_pipeline ]; then deadlock=$(DEADLOCK_tail_pipeline); fi; \
	  $(RUMUR) --quiet --threads 1 --deadlock-detection $$deadlock --output $(BUILD)/$$run.c $(BUILD)/$$run.m; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$$run $(BUILD)/$$run.c -lpthread; \
	  ./check.sh $(BUILD)/$$run $(BUILD)/$$run.log "$${expected//_/ }" || failed="$$failed $$run"; \
	done; \
	if [ -n "$$failed" ]; then echo "model: counterexamples not reproduced:$$failed"; exit 1; fi; \
	echo "model: every counterexample reproduced"

clean:
	rm -rf $(BUILD)
