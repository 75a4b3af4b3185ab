rtl/mee/regs/imc_mee_regs.sv
