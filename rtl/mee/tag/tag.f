rtl/mee/tag/imc_mee_tag_addr.sv
rtl/mee/tag/imc_mee_tag_mshr.sv
rtl/mee/tag/imc_mee_tag_wait.sv
rtl/mee/tag/imc_mee_tag_wbq.sv
rtl/mee/tag/imc_mee_tag_cache.sv
