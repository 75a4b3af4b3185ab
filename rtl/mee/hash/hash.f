rtl/mee/hash/imc_mee_hash_gf_mul.sv
rtl/mee/hash/imc_mee_hash_poly.sv
rtl/mee/hash/imc_mee_hash_verify.sv
rtl/mee/hash/imc_mee_hash_sign.sv
