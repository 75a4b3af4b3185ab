`verilator_config

// The package serves every unit, and no one build uses each of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/imc_pkg.sv"

// Upstream lock, cache, protection and QoS have no effect in this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_arlock'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_awlock'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_arcache'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_awcache'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_arprot'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_awprot'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_arqos'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/imc_top.sv" -match "*'i_up_awqos'"
