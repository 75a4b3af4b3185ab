# Mutation runs in the simulator

MUTANT_BUILD ?= $(SIM) $(SIM_FLAGS) --lint-only
MUTANT_SEEDS ?= $(or $(SEEDS),1 2 3)
MUTANT_FLAGS ?=

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build "$(MUTANT_BUILD)" --unit-run $(UNIT_RUN) \
	  --seeds "$(MUTANT_SEEDS)" $(MUTANT_FLAGS)
