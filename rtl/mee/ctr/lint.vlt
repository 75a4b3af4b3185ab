`verilator_config

// Linted alone, the unit uses only part of the engine's shared package
lint_off -rule UNUSEDPARAM -file "*rtl/mee/imc_mee_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/imc_mee_pkg.sv"

// The node address function takes the whole configuration, as the shared package's does
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/ctr/imc_mee_ctr_pkg.sv" -match "*'cfg'*"
