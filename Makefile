# Onehunga-IMC build and test

SHELL := bash

include tools/tools.mk
-include tools/synth.mk
-include tools/mutants.mk
include pnr/runs.mk
-include tools/pnr.mk

TOP ?= imc_top
RTL_LIST ?= rtl/imc.f
BUILD_DIR ?= build
TEST_DIR := $(BUILD_DIR)/test
SEEDS ?= 1 2 3
SV_SOURCES = $(shell find rtl dv -name '*.sv')
FORMAT_FLAGS = --port_declarations_indentation=indent --named_port_indentation=indent \
	--named_parameter_indentation=indent --formal_parameters_indentation=indent

UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)) \
	$(patsubst dv/mee/unit/%/tb.f,mee_%,$(wildcard dv/mee/unit/*/tb.f))
UNIT_RESULTS := $(foreach unit,$(UNITS),$(foreach seed,$(SEEDS),$(TEST_DIR)/$(unit).s$(seed).result))

.PHONY: all lint elab test unit model-tests top summary formal model format clean \
	coverage coverage-top coverage-report

all: lint elab test

# Parameters of the default build and of the ends of the tested ranges
BUILDS := default small large
PARAMS_default :=
PARAMS_small := META_ENTRIES=128 READ_TRACKERS=32 BASE_ENTRIES=16
PARAMS_large := META_ENTRIES=1024 READ_TRACKERS=96 BASE_ENTRIES=64

# Builds of the encryption engine, at the ends of its tested ranges
MEE_TOP := imc_mee_top
MEE_LIST := rtl/mee/mee.f
MEE_BUILDS := default small large
MEE_PARAMS_default :=
MEE_PARAMS_small := CTR_ENTRIES=64 TAG_ENTRIES=128 READ_TRACKERS=32
MEE_PARAMS_large := CTR_ENTRIES=512 TAG_ENTRIES=1024 READ_TRACKERS=96

# Lint with both front ends, waivers in lint/
lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-mee-,$(MEE_BUILDS))

lint-mee-%:
	@echo "lint: encryption engine $* build"
	verilator --lint-only -Wall --top-module $(MEE_TOP) lint/verilator.vlt -f $(MEE_LIST) \
	  $(addprefix -G,$(MEE_PARAMS_$*))
	slang --top $(MEE_TOP) -f lint/slang.f -f $(MEE_LIST) $(addprefix -G,$(MEE_PARAMS_$*))

lint-%:
	@echo "lint: $* build"
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(RTL_LIST) \
	  $(addprefix -G,$(PARAMS_$*))
	slang --top $(TOP) -f lint/slang.f -f $(RTL_LIST) $(addprefix -G,$(PARAMS_$*))

# Elaborate the whole design for synthesis
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-mee-,$(MEE_BUILDS))

elab-mee-%:
	@echo "elab: encryption engine $* build"
	$(SYNTH_LINT) --top $(MEE_TOP) -f $(MEE_LIST) $(addprefix -G ,$(MEE_PARAMS_$*))

elab-%:
	@echo "elab: $* build"
	$(SYNTH_LINT) --top $(TOP) -f $(RTL_LIST) $(addprefix -G ,$(PARAMS_$*))

# Unit testbenches on fixed seeds, and the top-level tests beside them
test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	-@$(MAKE) --no-print-directory -k unit model-tests top mee-top
	@$(MAKE) --no-print-directory summary

unit: $(UNIT_RESULTS)

$(TEST_DIR)/%.result:
	@$(UNIT_RUN) $(firstword $(subst .s, ,$*)) $(lastword $(subst .s, ,$*)) $(TEST_DIR)

# Tests of the reference model, one result file each
model-tests:
	@mkdir -p $(TEST_DIR)
	@echo "reference model tests: running"
	@python3 -m pytest -q -rA -p no:cacheprovider dv/model/tests > $(TEST_DIR)/model.log 2>&1; \
	status=$$?; tail -n 1 $(TEST_DIR)/model.log; \
	awk -v dir=$(TEST_DIR) '$$1 == "PASSED" || $$1 == "FAILED" || $$1 == "ERROR" { \
	  name = $$2; gsub(/[^A-Za-z0-9_.]/, "_", name); \
	  print ($$1 == "PASSED" ? "pass" : "fail") > (dir "/model." name ".result") }' \
	  $(TEST_DIR)/model.log; \
	if [ $$status -ne 0 ] && ! grep -qE '^(FAILED|ERROR) ' $(TEST_DIR)/model.log; then \
	  echo fail > $(TEST_DIR)/model.run.result; fi; \
	exit $$status

# Record one result file for each top-level test, and a failure if the runner fails
top:
	@mkdir -p $(TEST_DIR)
	@python3 dv/run_tests.py --skip-model-tests --build $(BUILD_DIR)/top $(addprefix --only ,$(ONLY)) $(if $(JOBS),--jobs $(JOBS)) $(if $(SEED),--seed $(SEED)) $(if $(VARIANT),--variant $(VARIANT)) 2>&1 | tee $(TEST_DIR)/top.log; status=$${PIPESTATUS[0]}; \
	awk -v dir=$(TEST_DIR) '($$1 == "PASS" || $$1 == "FAIL") && $$3 == "seed" { \
	  seed = $$4; sub(/:$$/, "", seed); build = ($$6 ~ /^build/) ? "." $$5 : ""; \
	  print ($$1 == "PASS" ? "pass" : "fail") > (dir "/top." $$2 ".s" seed build ".result") }' \
	  $(TEST_DIR)/top.log; \
	if [ $$status -ne 0 ] && ! grep -q '^ *FAIL ' $(TEST_DIR)/top.log; then \
	  echo fail > $(TEST_DIR)/top.run.result; fi; \
	exit $$status

# The encryption engine's model tests and top-level tests, one result file each
.PHONY: mee-top
mee-top:
	@mkdir -p $(TEST_DIR)
	@echo "encryption engine model tests: running"
	@python3 -m pytest -q -rA -p no:cacheprovider dv/mee/model/tests > $(TEST_DIR)/mee-model.log 2>&1; \
	model_status=$$?; tail -n 1 $(TEST_DIR)/mee-model.log; \
	awk -v dir=$(TEST_DIR) '$$1 == "PASSED" || $$1 == "FAILED" || $$1 == "ERROR" { \
	  name = $$2; gsub(/[^A-Za-z0-9_.]/, "_", name); \
	  print ($$1 == "PASSED" ? "pass" : "fail") > (dir "/mee-model." name ".result") }' \
	  $(TEST_DIR)/mee-model.log; \
	if [ $$model_status -ne 0 ] && ! grep -qE '^(FAILED|ERROR) ' $(TEST_DIR)/mee-model.log; then \
	  echo fail > $(TEST_DIR)/mee-model.run.result; fi; \
	python3 dv/run_tests.py --block mee --skip-model-tests --build $(BUILD_DIR)/mee-top $(if $(LONG),--long) $(addprefix --only ,$(ONLY)) $(if $(JOBS),--jobs $(JOBS)) $(if $(SEED),--seed $(SEED)) $(if $(VARIANT),--variant $(VARIANT)) 2>&1 | tee $(TEST_DIR)/mee-top.log; status=$${PIPESTATUS[0]}; \
	awk -v dir=$(TEST_DIR) '($$1 == "PASS" || $$1 == "FAIL") && $$3 == "seed" { \
	  seed = $$4; sub(/:$$/, "", seed); build = ($$6 ~ /^build/) ? "." $$5 : ""; \
	  print ($$1 == "PASS" ? "pass" : "fail") > (dir "/mee-top." $$2 ".s" seed build ".result") }' \
	  $(TEST_DIR)/mee-top.log; \
	if [ $$status -ne 0 ] && ! grep -q '^ *FAIL ' $(TEST_DIR)/mee-top.log; then \
	  echo fail > $(TEST_DIR)/mee-top.run.result; fi; \
	[ $$status -eq 0 ] && [ $$model_status -eq 0 ]

# Count results; a missing unit or top-level result fails
summary:
	@passed=0; failed=0; \
	for result in $(UNIT_RESULTS); do \
	  [ -f $$result ] || { failed=$$((failed + 1)); echo "missing: $$result"; }; \
	done; \
	ls $(TEST_DIR)/top.*.result > /dev/null 2>&1 || { failed=$$((failed + 1)); echo "missing: top-level results"; }; \
	ls $(TEST_DIR)/model.*.result > /dev/null 2>&1 || { failed=$$((failed + 1)); echo "missing: model results"; }; \
	ls $(TEST_DIR)/mee-top.*.result > /dev/null 2>&1 || { failed=$$((failed + 1)); echo "missing: encryption engine top-level results"; }; \
	ls $(TEST_DIR)/mee-model.*.result > /dev/null 2>&1 || { failed=$$((failed + 1)); echo "missing: encryption engine model results"; }; \
	for result in $(TEST_DIR)/*.result; do \
	  [ -f $$result ] || continue; \
	  if [ "$$(cat $$result)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "failed: $$result"; fi; \
	done; \
	known=$$(grep -c '^ *KNOWN ' $(TEST_DIR)/top.log 2>/dev/null); \
	[ "$${known:-0}" -eq 0 ] || echo "test: $$known known failures, listed in dv/known_failures.txt"; \
	known=$$(grep -c '^ *KNOWN ' $(TEST_DIR)/mee-top.log 2>/dev/null); \
	[ "$${known:-0}" -eq 0 ] || echo "test: $$known known failures, listed in dv/mee/known_failures.txt"; \
	echo "$$passed passed, $$failed failed" > $(TEST_DIR)/summary; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Proofs, one folder each under formal/; every task of a proof must end in a finished PASS,
# and a failed, undecided or timed-out task fails the target
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS := $(patsubst formal/%/,%,$(dir $(wildcard formal/*/*.sby)))
FORMAL_TIME_LIMIT ?= 1800

formal: $(addprefix formal-,$(FORMAL_JOBS))
	@[ -n "$(FORMAL_JOBS)" ] || { echo "formal: no proofs found"; exit 1; }
	@echo "formal: $(words $(FORMAL_JOBS)) proofs passed"

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(abspath $(FORMAL_DIR))/$* $(abspath $(FORMAL_DIR))/$*_*
	@echo "formal: $* started"
	@cd formal/$* && timeout $(FORMAL_TIME_LIMIT) sby -f --prefix $(abspath $(FORMAL_DIR))/$* $*.sby \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	status=$$?; passed=0; failed=0; \
	for dir in $(abspath $(FORMAL_DIR))/$* $(abspath $(FORMAL_DIR))/$*_*; do \
	  [ -f $$dir/config.sby ] || continue; \
	  if grep -q '^PASS' $$dir/status 2>/dev/null; then passed=$$((passed + 1)); \
	    echo "formal: $$(basename $$dir) passed"; \
	  else failed=$$((failed + 1)); \
	    echo "formal: $$(basename $$dir) FAILED ($$(cat $$dir/status 2>/dev/null || echo no status))"; fi; \
	done; \
	if [ $$status -ne 0 ] || [ $$failed -ne 0 ] || [ $$passed -eq 0 ]; then \
	  echo "formal: $* FAILED (exit status $$status), see $(FORMAL_DIR)/$*.log"; \
	  tail -n 5 $(abspath $(FORMAL_DIR))/$*.log; exit 1; fi

# Line, branch and cover-point coverage under Verilator, merged over the chosen runs
COV_DIR := $(BUILD_DIR)/coverage
COV_SEED := 1
COV_UNITS ?= $(filter-out mee_%,$(UNITS))
# Long throughput runs add time but no coverage the other modules miss
COV_SKIP ?= test_perf
COV_JOBS ?= 4
COV_UNIT_RESULTS := $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit).s$(COV_SEED).result)

coverage:
	@rm -rf $(COV_DIR)/top $(COV_DIR)/top.result $(COV_DIR)/unit/*.result $(COV_DIR)/unit/*.dat
	-@$(MAKE) --no-print-directory -k coverage-top $(COV_UNIT_RESULTS)
	@$(MAKE) --no-print-directory coverage-report

$(COV_DIR)/unit/%.result:
	@dv/coverage/unit.sh $(firstword $(subst .s, ,$*)) $(lastword $(subst .s, ,$*)) $(COV_DIR)/unit

coverage-top:
	@mkdir -p $(COV_DIR)
	@python3 dv/run_tests.py --simulator verilator --skip-model-tests --build $(COV_DIR)/top \
	  --variant default --seed $(COV_SEED) $(addprefix --only ,$(COV_TESTS)) $(addprefix --skip ,$(COV_SKIP)) \
	  --jobs $(COV_JOBS) --build-jobs $(COV_JOBS) 2>&1 | tee $(COV_DIR)/top.log; \
	status=$${PIPESTATUS[0]}; \
	if [ $$status -eq 0 ]; then echo pass > $(COV_DIR)/top.result; else echo fail > $(COV_DIR)/top.result; fi; \
	exit $$status

# Merge every run that left coverage, then fail on a failed or missing run or a missed target
coverage-report:
	@echo "coverage: merging $$(ls $(COV_DIR)/unit/*.dat $(COV_DIR)/top/*/coverage.dat 2>/dev/null | wc -l) runs"
	@verilator_coverage -write $(COV_DIR)/merged.dat $(COV_DIR)/unit/*.dat $(COV_DIR)/top/*/coverage.dat
	@status=0; \
	python3 dv/coverage/report.py $(COV_DIR)/merged.dat --summary $(COV_DIR)/summary.txt || status=1; \
	for result in $(COV_UNIT_RESULTS) $(COV_DIR)/top.result; do \
	  if [ ! -f $$result ]; then echo "coverage: missing $$result"; status=1; \
	  elif [ "$$(cat $$result)" != pass ]; then echo "coverage: failed run $$result"; status=1; fi; \
	done; \
	exit $$status

# Protocol models, outside CI
model:
	$(MAKE) -C model

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD_DIR)
