rtl/imc_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_ram_1r1w.sv
-f rtl/macros/macros.f
-f rtl/mig/mig.f
dv/unit/mig/tb_mig.sv
