rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/rekey/rekey.f
dv/mee/unit/reenc/tb_reenc.sv
dv/mee/unit/reenc/tb_mee_reenc.sv
