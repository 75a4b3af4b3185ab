# Layout rules: synthesis of each layout run, then the router under the
# OpenROAD flow scripts, then the check of its reports

pnr_default_goal := $(.DEFAULT_GOAL)

PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_THREADS ?= 4
PNR_ROUTER ?= $(shell command -v laypnr)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_THREADS)

.PHONY: pnr pnr-summary gate $(addprefix pnr-,$(PNR_RUNS))

pnr:
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_RUNS)) gate
	@$(MAKE) --no-print-directory pnr-summary

# Synthesize, lay out and check one run with the top and file list of its synthesis unit;
# the macros are those the netlist uses
$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: $* synthesis started"
	@$(SYNTH_ENV) SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYNTH_FIGURES= \
	  SYNTH_PARAMS='$(PNR_PARAMS_$*)' SYNTH_STAGES=$(abspath $(PNR_DIR)/$*/eq/stages) \
	  gatesyn $(SYNTH_SCRIPT) $(SYNTH_TOP_$*) $(PNR_DIR)/$*/synth $(PNR_SDC) \
	  $(or $(SYNTH_COMMON_$*),$(SYNTH_COMMON)) -f $(SYNTH_LIST_$*) > $(PNR_DIR)/$*/synth.log 2>&1 \
	  || { echo "pnr: $* synthesis failed, see $(PNR_DIR)/$*/synth.log"; exit 1; }
	@echo "pnr: $* layout started"
	@macros="$$(grep -o -w -E 'fake(ram7|regfile)_[0-9x]+' $(PNR_DIR)/$*/synth/netlist.v | sort -u | tr '\n' ' ')"; \
	$(PNR_FLOW) WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) PNR_RUN=$* PNR_TOP=$(SYNTH_TOP_$*) \
	  PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/netlist.v) PNR_SDC=$(abspath $(PNR_SDC)) \
	  PNR_MACROS="$$macros" PNR_UTILIZATION=$(PNR_UTILIZATION_$*) PNR_HALO="$(PNR_HALO_$*)" \
	  > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { echo "pnr: $* layout failed, see $(PNR_DIR)/$*/flow.log"; tail -5 $(PNR_DIR)/$*/flow.log; exit 1; }
	@python3 pnr/check_layout.py $* $(PNR_DIR)/$*/flow | tee $(PNR_DIR)/$*/check.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || exit 1
	@echo "pnr: $* equivalence check started"
	@tools/pnr_equiv.sh $(PNR_DIR)/$*/eq $(SYNTH_TOP_$*) \
	  $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v '$(PNR_PARAMS_$*)' \
	  $(or $(SYNTH_COMMON_$*),$(SYNTH_COMMON)) -f $(SYNTH_LIST_$*) | tee -a $(PNR_DIR)/$*/check.txt; \
	exit $${PIPESTATUS[0]}

# Gate-level checks of the synthesized tops from unknown state: for each
# netlist a top-level test, and every control output known after each reset.
# A check is netlist:file:top; a cocotb module (.py) runs through the engine's
# test runner, without two-state start values, and a testbench runs alone.
GATE_DIR ?= $(BUILD_DIR)/gate
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_NETLISTS := top mee_top
GATE_TESTS := top:dv/unit/system/tb_system.sv:tb_system top:dv/gate/tb_gate_reset.sv:tb_gate_reset \
	mee_top:dv/gate/tb_gate_mee_reset.sv:tb_gate_mee_reset \
	mee_top:dv/gate/test_gate_mee_smoke.py:test_gate_mee_smoke
GATE_TIME_LIMIT ?= 7200
GATE_COCOTB_SIM = $(SIM) $(SIM_FLAGS) -nospecify -vpi $(COCOTB_VPI)

gate:
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@failed=0; \
	for netlist in $(GATE_NETLISTS); do \
	  if $(SYNTH_MAKE) synth-$$netlist; then \
	    printf '%s\n' $(SYNTH_DIR)/$$netlist/netlist.v $(GATE_CELLS) $(wildcard rtl/macros/*.sv) > $(GATE_DIR)/$$netlist.f; \
	  else echo "gate: $$netlist synthesis failed"; failed=1; fi; \
	done; \
	for test in $(GATE_TESTS); do \
	  netlist=$${test%%:*}; rest=$${test#*:}; file=$${rest%%:*}; top=$${rest##*:}; log=$(GATE_DIR)/$$top.log; \
	  echo "gate: $$top started on the $$netlist netlist"; \
	  if [ ! -f $(GATE_DIR)/$$netlist.f ]; then \
	    echo "no netlist of $$netlist" > $$log; status=1; \
	  elif [ "$${file##*.}" = py ]; then \
	    COCOTB_SIM='$(GATE_COCOTB_SIM)' COCOTB_SIM_SEED_ARGS='--seed {seed}' \
	    python3 dv/run_tests.py --block mee --skip-model-tests --build $(GATE_DIR)/$$top \
	      --module-file $$file --filelist $(GATE_DIR)/$$netlist.f --seed 1 --jobs 1 \
	      --time-limit $(GATE_TIME_LIMIT) > $$log 2>&1; \
	    status=$$?; \
	    grep -Eq '^1 passed, 0 failed$$' $$log || status=1; \
	  else \
	    timeout $(GATE_TIME_LIMIT) $(SIM) $(SIM_FLAGS) -nospecify -f $(GATE_DIR)/$$netlist.f $$file --top $$top --seed 1 > $$log 2>&1; \
	    status=$$?; \
	    grep -Eq '^[[:space:]]*PASS[[:space:]]*$$' $$log || status=1; \
	  fi; \
	  if [ $$status -eq 0 ] && ! grep -Eq '^(ERROR|FATAL)' $$log; then \
	    echo "gate: $$top PASS" | tee -a $(GATE_DIR)/check.txt; \
	  else echo "gate: $$top FAIL, see $$log" | tee -a $(GATE_DIR)/check.txt; failed=1; fi; \
	done; \
	exit $$failed

# Collect every run's check; a run without a passing check fails
pnr-summary:
	@failed=0; \
	for run in $(PNR_RUNS); do \
	  check=$(PNR_DIR)/$$run/check.txt; \
	  if [ -f $$check ]; then head -n 1 $$check; else echo "layout $$run: no result"; fi; \
	  grep -h '^equiv:' $$check 2>/dev/null; \
	  if ! grep -q ': PASS$$' $$check 2>/dev/null || ! grep -q '^equiv: .*(exit 0)$$' $$check; then \
	    echo "layout $$run: failed"; failed=$$((failed + 1)); fi; \
	done; \
	echo "pnr: $$failed of $(words $(PNR_RUNS)) layouts failed"; \
	cat $(GATE_DIR)/check.txt 2>/dev/null; \
	gates=$$(grep -c ' PASS$$' $(GATE_DIR)/check.txt 2>/dev/null); \
	if [ "$${gates:-0}" -ne $(words $(GATE_TESTS)) ]; then echo "pnr: gate-level checks failed"; failed=$$((failed + 1)); fi; \
	[ $$failed -eq 0 ]

.DEFAULT_GOAL := $(pnr_default_goal)
