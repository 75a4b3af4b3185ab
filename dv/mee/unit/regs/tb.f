rtl/mee/imc_mee_pkg.sv
-f rtl/mee/regs/regs.f
dv/mee/unit/regs/tb_regs.sv
dv/mee/unit/regs/tb_mee_regs.sv
