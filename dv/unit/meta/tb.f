rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/meta/meta.f
dv/unit/meta/tb_meta_body.sv
dv/unit/meta/tb_meta.sv
