rtl/meta/imc_meta_rams.sv
rtl/meta/imc_meta_update.sv
rtl/meta/imc_meta_miss.sv
rtl/meta/imc_meta_cache.sv
