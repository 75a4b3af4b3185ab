# Murphi protocol models

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
BUILD ?= ../build/model
TIME_LIMIT ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --counterexample-trace diff

# Configurations: a model and the constants changed from its defaults
RUNS := imc_protocol imc_protocol_pageop imc_protocol_reset imc_pipeline imc_mee_tree \
	imc_mee_tree_two_tops
MODEL_imc_protocol := imc_protocol
MODEL_imc_protocol_pageop := imc_protocol
MODEL_imc_protocol_reset := imc_protocol
MODEL_imc_pipeline := imc_pipeline
MODEL_imc_mee_tree := imc_mee_tree
MODEL_imc_mee_tree_two_tops := imc_mee_tree
SET_imc_protocol_pageop := ERRORS=0 PAGE_OPS=1 OPS=2 BUDGET=2
SET_imc_protocol_reset := ERRORS=0 RESETS=1
SET_imc_mee_tree_two_tops := LEAVES=4 TOPS=2 CHANGES=2 MAX_CTR=1 FLUSHES=0

# Rules whose counterexamples are replayed, each with the run that finds it
COUNTEREXAMPLES := \
	imc_protocol:SAME_CYCLE_CHECK \
	imc_protocol:WRITE_WAITS_READ \
	imc_protocol:FILL_WAITS_WRITEBACK \
	imc_protocol:PIN_BLOCKS_VICTIM \
	imc_protocol_pageop:GRACE_PERIOD \
	imc_protocol_reset:QUIET_PERIOD \
	imc_pipeline:RMW_BYPASS \
	imc_pipeline:VICTIM_SEES_LOOKUP \
	imc_pipeline:PIN_UNTIL_FIELD_WRITTEN \
	imc_pipeline:UPDATE_AGING \
	imc_mee_tree:PARENT_FIRST \
	imc_mee_tree:FILL_WAITS_WRITEBACK \
	imc_mee_tree:PIN_LIMIT \
	imc_mee_tree:FLUSH_CLEANS \
	imc_mee_tree:PATH_AT_ONCE

.PHONY: all counterexamples replay clean $(RUNS)

all: $(RUNS)

# Write a run's model with its constants replaced
define constants
sed -e '' $(foreach pair,$(2),-e 's/^  $(word 1,$(subst =, ,$(pair))): [a-z0-9]*;/  $(word 1,$(subst =, ,$(pair))): $(word 2,$(subst =, ,$(pair)));/') $(1).m
endef

$(BUILD):
	mkdir -p $@

# Translate, compile and check one run; a time-out or a missing verdict fails it
$(RUNS): %: | $(BUILD)
	@echo "model $@: translating"
	@$(call constants,$(MODEL_$@),$(SET_$@)) > $(BUILD)/$@.m
	@$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/$@.c $(BUILD)/$@.m
	@$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@echo "model $@: checking"
	@timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; \
	  status=$$?; grep -E "states, .* rules fired" $(BUILD)/$@.log; \
	  if [ $$status -eq 124 ]; then echo "model $@: FAILED (time limit of $(TIME_LIMIT) s)"; exit 1; fi; \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(BUILD)/$@.log); \
	  if [ -z "$$states" ] || [ "$$states" -lt 2 ]; then echo "model $@: FAILED (no states explored)"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    grep -A2 "error trace for the error" $(BUILD)/$@.log | tail -n 1; \
	    echo "model $@: FAILED, trace in $(BUILD)/$@.log"; exit 1; fi; \
	  echo "model $@: passed"

# Turn off each rule in turn; the checker must then find an error
counterexamples: | $(BUILD)
	@failed=0; \
	for item in $(COUNTEREXAMPLES); do \
	  run=$${item%%:*}; rule=$${item##*:}; name=$$run.no_$$rule; \
	  $(MAKE) --no-print-directory -s replay RUN=$$run RULE=$$rule NAME=$$name || { failed=1; continue; }; \
	  timeout $(TIME_LIMIT) $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] && [ $$status -ne 124 ] && grep -q "error trace for the error" $(BUILD)/$$name.log; then \
	    echo "without $$rule: $$(grep -A2 'error trace for the error' $(BUILD)/$$name.log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	  else echo "without $$rule: no error found (exit $$status), FAILED"; failed=1; fi; \
	done; exit $$failed

# Build one run with one rule turned off
replay: | $(BUILD)
	@$(call constants,$(MODEL_$(RUN)),$(SET_$(RUN)) $(RULE)=false) > $(BUILD)/$(NAME).m
	@$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/$(NAME).c $(BUILD)/$(NAME).m
	@$(CC) $(CFLAGS) -o $(BUILD)/$(NAME) $(BUILD)/$(NAME).c -lpthread

clean:
	rm -rf $(BUILD)
