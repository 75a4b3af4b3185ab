rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/rekey/rekey.f
dv/mee/unit/rekey/tb_rekey.sv
dv/mee/unit/rekey/tb_mee_rekey.sv
