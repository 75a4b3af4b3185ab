rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/dn/dn.f
dv/unit/dn/tb_dn.sv
