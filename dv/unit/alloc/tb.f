rtl/imc_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_skid.sv
rtl/common/imc_ram_1p.sv
rtl/common/imc_ram_1r1w.sv
rtl/alloc/imc_alloc_prefetch.sv
rtl/alloc/imc_alloc_grace.sv
rtl/alloc/imc_alloc.sv
dv/unit/alloc/tb_alloc.sv
