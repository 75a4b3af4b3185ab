# Synthesis and timing rules

# Slow-corner synthesis of the whole top and of each unit alone, with the
# RAM macros as black boxes timed by the platform's Liberty files.

# Leave the default goal to the including Makefile
synth_default_goal := $(.DEFAULT_GOAL)

SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_SDC ?= syn/imc.sdc
SYNTH_SCRIPT := tools/synth_imc.tcl
SYNTH_THREADS ?= $(shell nproc)
SYNTH_VT ?= R
SYNTH_EFFORT ?= medium
SYNTH_MACROS := $(basename $(notdir $(wildcard rtl/macros/*.sv)))

# Build the buffer trees of wide nets into the netlist, so that its own timing
# report counts them; by default they are left to layout and timed unbuffered.
SYNTH_FIGURES ?= pin_trees 4

# Units synthesized alone: name, top module and file list
SYNTH_UNITS := up meta comp decomp base alloc mig dn regs
SYNTH_TOP_up := imc_up_axi
SYNTH_TOP_meta := imc_meta_cache
SYNTH_TOP_comp := imc_comp
SYNTH_TOP_decomp := imc_decomp
SYNTH_TOP_base := imc_base_cache
SYNTH_TOP_alloc := imc_alloc
SYNTH_TOP_mig := imc_mig
SYNTH_TOP_dn := imc_dn_axi
SYNTH_TOP_regs := imc_regs
SYNTH_LIST_up := rtl/up/up.f
SYNTH_LIST_meta := rtl/meta/meta.f
SYNTH_LIST_comp := rtl/codec/codec.f
SYNTH_LIST_decomp := rtl/codec/codec.f
SYNTH_LIST_base := rtl/base/base.f
SYNTH_LIST_alloc := rtl/alloc/alloc.f
SYNTH_LIST_mig := rtl/mig/mig.f
SYNTH_LIST_dn := rtl/dn/dn.f
SYNTH_LIST_regs := rtl/regs/regs.f
SYNTH_COMMON := rtl/imc_pkg.sv -f rtl/common/common.f

# Units of the encryption engine, on the engine's own package
SYNTH_MEE_UNITS := mee_verify mee_sign mee_aes mee_tag
SYNTH_MEE_UNITS += mee_regs mee_rekey mee_dn mee_ctr mee_up
SYNTH_TOP_mee_regs := imc_mee_regs
SYNTH_TOP_mee_rekey := imc_mee_rekey_engine
SYNTH_TOP_mee_dn := imc_mee_dn_axi
SYNTH_TOP_mee_ctr := imc_mee_ctr_cache
SYNTH_TOP_mee_up := imc_mee_up_axi
SYNTH_LIST_mee_ctr := rtl/mee/ctr/ctr.f
SYNTH_LIST_mee_up := rtl/mee/up/up.f
SYNTH_LIST_mee_regs := rtl/mee/regs/regs.f
SYNTH_LIST_mee_rekey := rtl/mee/rekey/rekey.f
SYNTH_LIST_mee_dn := rtl/mee/hash/hash.f -f rtl/mee/dn/dn.f
SYNTH_UNITS += $(SYNTH_MEE_UNITS)
SYNTH_TOP_mee_verify := imc_mee_hash_verify
SYNTH_TOP_mee_sign := imc_mee_hash_sign
SYNTH_TOP_mee_aes := imc_mee_aes_engine
SYNTH_TOP_mee_tag := imc_mee_tag_cache
SYNTH_LIST_mee_verify := rtl/mee/hash/hash.f
SYNTH_LIST_mee_sign := rtl/mee/hash/hash.f
SYNTH_LIST_mee_aes := rtl/mee/hash/hash.f -f rtl/mee/aes/aes.f
SYNTH_LIST_mee_tag := rtl/mee/tag/tag.f
$(foreach unit,$(SYNTH_MEE_UNITS),$(eval SYNTH_COMMON_$(unit) := rtl/mee/imc_mee_pkg.sv -f rtl/common/common.f))

# Largest array built from flops, in bits. The metadata cache keeps its tags
# and its 512 page headers of 32 bits in flops by design; runs that hold them
# take its size. Every other array past 4,096 bits must go to a macro.
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_FLOP_ARRAY_BITS := 16384
SYNTH_MEMORY_top := $(SYNTH_FLOP_ARRAY_BITS)
SYNTH_MEMORY_meta := $(SYNTH_FLOP_ARRAY_BITS)

SYNTH_RUNS := top mee_top $(SYNTH_UNITS)

SYNTH_ENV = FLOW_HOME=$(FLOW_HOME) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_VT='$(SYNTH_VT)' \
	SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_MACROS='$(SYNTH_MACROS)' SYNTH_FIGURES='$(SYNTH_FIGURES)'

# Run one synthesis and keep its log; a constraint that was not applied fails the run
define synth_run
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth: $(1) ($(2)) started"
	@$(SYNTH_ENV) SYNTH_MEMORY_MAX_BITS=$(or $(SYNTH_MEMORY_$(1)),$(SYNTH_MEMORY_MAX_BITS)) \
	  gatesyn $(SYNTH_SCRIPT) $(2) $(SYNTH_DIR)/$(1) $(SYNTH_SDC) $(3) \
	  > $(SYNTH_DIR)/$(1)/log 2>&1 \
	  || { echo "synth: $(1) failed, see $(SYNTH_DIR)/$(1)/log"; tail -5 $(SYNTH_DIR)/$(1)/log; exit 1; }
	@if grep -q 'SDC-00[0-9]' $(SYNTH_DIR)/$(1)/log; then \
	  echo "synth: $(1) has constraints that were not applied:"; \
	  grep 'SDC-00[0-9]' $(SYNTH_DIR)/$(1)/log; exit 1; fi
	@grep -h '\[FLOW-040\]' $(SYNTH_DIR)/$(1)/log > $(SYNTH_DIR)/$(1)/estimate_note.txt \
	  || { echo "synth: $(1) has no layout estimate in its log"; exit 1; }
	@echo "synth: $(1) done, worst setup slack $$(awk '/worst slack/ {print $$3}' $(SYNTH_DIR)/$(1)/worst_slack.rpt) ps"
endef

.PHONY: synth synth-top synth-mee_top synth-units synth-summary $(addprefix synth-,$(SYNTH_UNITS))

SYNTH_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

synth:
	-@$(SYNTH_MAKE) -k synth-top synth-mee_top synth-units
	@$(SYNTH_MAKE) synth-summary

synth-top:
	$(call synth_run,top,$(TOP),-f $(RTL_LIST))

# The encryption engine's top, on its own file list
synth-mee_top:
	$(call synth_run,mee_top,imc_mee_top,-f rtl/mee/mee.f)

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	$(call synth_run,$*,$(SYNTH_TOP_$*),$(or $(SYNTH_COMMON_$*),$(SYNTH_COMMON)) -f $(SYNTH_LIST_$*))

# Summarize every run: the netlist's own timing, and the layout estimate of
# the log, which adds the clock tree and port buffers. A missing report or a
# negative netlist slack fails.
synth-summary:
	@failed=0; \
	printf '%-8s %-16s %10s %12s %8s %10s\n' run top slack_ps estimate_ps cells registers \
	  | tee $(SYNTH_DIR)/summary.txt; \
	for run in $(SYNTH_RUNS); do \
	  dir=$(SYNTH_DIR)/$$run; \
	  if [ ! -s $$dir/results.rpt ] || [ ! -s $$dir/units.rpt ] || [ ! -s $$dir/estimate_note.txt ]; then \
	    echo "synth: $$run has no reports" | tee -a $(SYNTH_DIR)/summary.txt; failed=$$((failed + 1)); continue; fi; \
	  slack=$$(awk '$$1 == "worst" && $$2 == "slack" {print $$3}' $$dir/results.rpt); \
	  cells=$$(awk '$$1 == "cells" {print $$2}' $$dir/results.rpt); \
	  registers=$$(awk '$$1 == "registers" {print $$2}' $$dir/results.rpt); \
	  estimate=$$(sed -n -e 's/.* met with \([0-9.]*\) ps to spare.*/\1/p' \
	    -e 's/.* missed by \([0-9.]*\) ps.*/-\1/p' $$dir/estimate_note.txt); \
	  top=$$(sed -n 's/^synth: \([A-Za-z0-9_]*\) from .*/\1/p' $$dir/log); \
	  printf '%-8s %-16s %10s %12s %8s %10s\n' $$run "$$top" "$$slack" "$${estimate:-none}" "$$cells" "$$registers" \
	    | tee -a $(SYNTH_DIR)/summary.txt; \
	  case "$$slack" in ''|none|-*) failed=$$((failed + 1));; esac; \
	  case "$$estimate" in ''|-*) failed=$$((failed + 1));; esac; \
	done; \
	echo "synth: $$failed checks failed over $(words $(SYNTH_RUNS)) runs" | tee -a $(SYNTH_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

.DEFAULT_GOAL := $(synth_default_goal)
