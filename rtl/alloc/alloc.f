rtl/alloc/imc_alloc_prefetch.sv
rtl/alloc/imc_alloc_grace.sv
rtl/alloc/imc_alloc.sv
