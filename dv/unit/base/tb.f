-f rtl/macros/macros.f
rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/base/base.f
dv/unit/base/tb_base_body.sv
dv/unit/base/tb_base.sv
