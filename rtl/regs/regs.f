rtl/regs/imc_regs.sv
