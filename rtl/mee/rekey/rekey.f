rtl/mee/rekey/imc_mee_rekey_init.sv
rtl/mee/rekey/imc_mee_rekey_engine.sv
