rtl/imc_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_skid.sv
rtl/common/imc_ram_1p.sv
rtl/common/imc_ram_1r1w.sv
-f rtl/alloc/alloc.f
dv/unit/alloc/tb_alloc.sv
