rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/hash/hash.f
-f rtl/mee/dn/dn.f
dv/mee/unit/dn/tb_dn.sv
dv/mee/unit/dn/tb_mee_dn.sv
