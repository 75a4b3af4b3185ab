# Team tool commands

# Simulator
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
UNIT_RUN ?= tools/run_unit.sh

# Lint of the design by synthesis: no latch, loop, undriven or multiply driven net
MACRO_NAMES = $(basename $(notdir $(wildcard rtl/macros/*.sv)))
SYNTH_LINT ?= gatesyn lint --rules chip --no-latches --portable \
	$(addprefix --blackbox ,$(MACRO_NAMES))

# Simulator command line for cocotb, taken by dv/run_tests.py from the environment
COCOTB_VPI := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
export COCOTB_SIM := $(SIM) $(SIM_FLAGS) -vpi $(COCOTB_VPI)
export COCOTB_SIM_SEED_ARGS = --seed {seed} --two-state=random:{seed} --two-state-module {top}
export PYGPI_PYTHON_BIN := $(shell cocotb-config --python-bin 2>/dev/null)
export GPI_USERS := $(shell cocotb-config --libpython 2>/dev/null);$(shell cocotb-config --pygpi-entry-point 2>/dev/null)
