`verilator_config

// The package serves every unit, and no one build uses each of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/imc_pkg.sv"
