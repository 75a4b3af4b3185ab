rtl/mig/imc_mig_pkg.sv
rtl/mig/imc_mig_region.sv
rtl/mig/imc_mig_linebuf.sv
rtl/mig/imc_mig_init.sv
rtl/mig/imc_mig_place.sv
rtl/mig/imc_mig_decide.sv
rtl/mig/imc_mig_entry.sv
rtl/mig/imc_mig_slot.sv
rtl/mig/imc_mig_policy.sv
rtl/mig/imc_mig_walker.sv
rtl/mig/imc_mig_queue.sv
rtl/mig/imc_mig_arbiter.sv
rtl/mig/imc_mig_lines.sv
rtl/mig/imc_mig.sv
