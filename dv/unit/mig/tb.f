rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/mig/mig.f
dv/unit/mig/tb_mig.sv
