rtl/mee/ctr/imc_mee_ctr_pkg.sv
rtl/mee/ctr/imc_mee_ctr_tags.sv
rtl/mee/ctr/imc_mee_ctr_root.sv
rtl/mee/ctr/imc_mee_ctr_pipe.sv
rtl/mee/ctr/imc_mee_ctr_walk.sv
rtl/mee/ctr/imc_mee_ctr_mshr.sv
rtl/mee/ctr/imc_mee_ctr_wbq.sv
rtl/mee/ctr/imc_mee_ctr_flush.sv
rtl/mee/ctr/imc_mee_ctr_cache.sv
