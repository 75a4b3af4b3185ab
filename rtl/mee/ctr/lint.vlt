`verilator_config

// Linted alone, the unit uses only part of the engine's shared package
lint_off -rule UNUSEDPARAM -file "*rtl/mee/imc_mee_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/imc_mee_pkg.sv"
