rtl/mee/regs/imc_mee_regs_geometry.sv
rtl/mee/regs/imc_mee_regs.sv
