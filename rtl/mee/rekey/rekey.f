rtl/mee/rekey/imc_mee_rekey_init.sv
rtl/mee/rekey/imc_mee_rekey_pick.sv
rtl/mee/rekey/imc_mee_rekey_buffer.sv
rtl/mee/rekey/imc_mee_rekey_slot.sv
rtl/mee/rekey/imc_mee_rekey_engine.sv
