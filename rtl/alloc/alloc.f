rtl/alloc/imc_alloc_step.sv
rtl/alloc/imc_alloc_count.sv
rtl/alloc/imc_alloc_prefetch.sv
rtl/alloc/imc_alloc_grace.sv
rtl/alloc/imc_alloc_reader.sv
rtl/alloc/imc_alloc_gather.sv
rtl/alloc/imc_alloc_ring.sv
rtl/alloc/imc_alloc.sv
