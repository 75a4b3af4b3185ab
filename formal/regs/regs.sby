[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top imc_regs_formal imc_pkg.sv imc_regs.sv imc_regs_formal.sv
prep -top imc_regs_formal

[files]
../../rtl/imc_pkg.sv
../../rtl/regs/imc_regs.sv
imc_regs_formal.sv
