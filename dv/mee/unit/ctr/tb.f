rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/ctr/ctr.f
dv/mee/unit/ctr/tb_ctr_env.sv
dv/mee/unit/ctr/tb_ctr.sv
dv/mee/unit/ctr/tb_mee_ctr.sv
