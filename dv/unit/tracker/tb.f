rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/up/up.f
dv/unit/tracker/tb_tracker.sv
