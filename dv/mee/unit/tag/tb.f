rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/tag/tag.f
dv/mee/unit/tag/tb_tag.sv
dv/mee/unit/tag/tb_mee_tag.sv
