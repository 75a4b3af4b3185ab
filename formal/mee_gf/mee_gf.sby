# GF(2^64) product against the shift-and-add reference, at full width. The steps task
# proves that each bit of b adds the same to the product as to the reference, and the
# product task takes those steps as assumptions and proves the whole product.
[tasks]
steps
product

[options]
mode prove

[engines]
# Merge the equivalent nodes of each step first, which the SAT sweep finds at once. The sweep
# is slow on a faulty multiplier, so plain PDR runs beside it to find the counterexample.
steps: abc &get; &fraig -x; &put; pdr
steps: abc pdr
product: abc pdr

[script]
steps: read_slang --top imc_mee_gf_formal imc_mee_pkg.sv imc_mee_hash_gf_mul.sv imc_mee_gf_formal.sv
product: read_slang -D ASSUME_STEPS --top imc_mee_gf_formal imc_mee_pkg.sv imc_mee_hash_gf_mul.sv imc_mee_gf_formal.sv
# The product task needs only the steps, so the multiplier's own logic is cut away
product: cutpoint w:u_dut.o_product
prep -top imc_mee_gf_formal

[files]
../../rtl/mee/imc_mee_pkg.sv
../../rtl/mee/hash/imc_mee_hash_gf_mul.sv
imc_mee_gf_formal.sv
