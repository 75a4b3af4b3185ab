rtl/codec/imc_comp_adder.sv
rtl/codec/imc_comp.sv
rtl/codec/imc_decomp.sv
