# Onehunga-IMC build and test

include tools/tools.mk

TOP ?= imc_top
RTL_LIST ?= rtl/imc.f
BUILD_DIR ?= build
TEST_DIR := $(BUILD_DIR)/test
SEEDS ?= 1 2 3
SV_SOURCES = $(shell find rtl dv -name '*.sv')
FORMAT_FLAGS = --port_declarations_indentation=indent --named_port_indentation=indent \
	--named_parameter_indentation=indent --formal_parameters_indentation=indent

UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_RESULTS := $(foreach unit,$(UNITS),$(foreach seed,$(SEEDS),$(TEST_DIR)/$(unit).s$(seed).result))

.PHONY: all lint lint-verilator lint-slang elab test unit top summary model format clean

all: lint elab test

# Lint with both front ends, waivers in lint/
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(RTL_LIST)

lint-slang:
	slang --top $(TOP) -f lint/slang.f -f $(RTL_LIST)

# Elaborate the whole design for synthesis
elab:
	$(SYNTH_LINT) --top $(TOP) -f $(RTL_LIST)

# Unit testbenches on fixed seeds, then the top-level tests
test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	-@$(MAKE) --no-print-directory -k unit
	-@$(MAKE) --no-print-directory top
	@$(MAKE) --no-print-directory summary

unit: $(UNIT_RESULTS)

$(TEST_DIR)/%.result:
	@$(UNIT_RUN) $(firstword $(subst .s, ,$*)) $(lastword $(subst .s, ,$*)) $(TEST_DIR)

top:
	@echo "top-level tests: running"
	@if python3 dv/run_tests.py; then echo pass > $(TEST_DIR)/top.result; \
	else echo fail > $(TEST_DIR)/top.result; echo "top-level tests: FAIL"; exit 1; fi

# Count results; a unit run or the top-level run without a result fails
summary:
	@passed=0; failed=0; \
	for result in $(UNIT_RESULTS) $(TEST_DIR)/top.result; do \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "failed: $$result"; fi; \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Protocol models, outside CI
model:
	$(MAKE) -C model

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD_DIR)
