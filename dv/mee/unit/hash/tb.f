rtl/mee/imc_mee_pkg.sv
-f rtl/mee/hash/hash.f
dv/mee/unit/hash/tb_hash.sv
dv/mee/unit/hash/tb_mee_hash.sv
