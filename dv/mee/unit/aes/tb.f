rtl/mee/imc_mee_pkg.sv
-f rtl/mee/hash/hash.f
-f rtl/mee/aes/aes.f
dv/mee/unit/aes/tb_aes.sv
dv/mee/unit/aes/tb_mee_aes.sv
