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

// A page operation's compressed line needs neither the raw copy, which only foreground
// writes store, nor the requester, page and base fields, which its slot already holds
lint_off -rule UNUSEDSIGNAL -file "*rtl/mig/imc_mig_lines.sv" -match "*'i_comp_rsp'*"

// The engine's package serves every unit, and no one unit uses each of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/mee/imc_mee_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/imc_mee_pkg.sv"

// The engine ignores upstream lock, cache, protection and QoS
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/imc_mee_top.sv" -match "*'unused_attributes'"

// The counter cache's node address function takes the whole configuration, as the shared
// package's does, and reads only the bases of the tree
lint_off -rule UNUSEDSIGNAL -file "*rtl/mee/ctr/imc_mee_ctr_pkg.sv" -match "*'cfg'*"
