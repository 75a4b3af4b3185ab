rtl/base/imc_base_cache.sv
