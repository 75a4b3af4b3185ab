rtl/codec/imc_comp.sv
rtl/codec/imc_decomp.sv
