rtl/mee/aes/imc_mee_aes_sbox.sv
rtl/mee/aes/imc_mee_aes_round.sv
rtl/mee/aes/imc_mee_aes_key.sv
rtl/mee/aes/imc_mee_aes_engine.sv
