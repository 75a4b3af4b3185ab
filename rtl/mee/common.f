rtl/common/imc_fifo.sv
rtl/common/imc_skid.sv
rtl/common/imc_ram_1p.sv
rtl/common/imc_ram_1r1w.sv
-f rtl/macros/macros.f
