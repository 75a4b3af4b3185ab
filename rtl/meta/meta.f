rtl/meta/imc_meta_pkg.sv
rtl/meta/imc_meta_rams.sv
rtl/meta/imc_meta_place.sv
rtl/meta/imc_meta_lock.sv
rtl/meta/imc_meta_update.sv
rtl/meta/imc_meta_miss.sv
rtl/meta/imc_meta_entries.sv
rtl/meta/imc_meta_answer.sv
rtl/meta/imc_meta_cache.sv
