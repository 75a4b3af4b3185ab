rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/up/up.f
dv/mee/unit/up/tb_up_env.sv
dv/mee/unit/up/tb_up.sv
dv/mee/unit/up/tb_mee_up.sv
