-f rtl/macros/macros.f
rtl/common/imc_fifo.sv
rtl/common/imc_skid.sv
rtl/common/imc_ram_1p.sv
rtl/common/imc_ram_1r1w.sv
rtl/common/imc_comp_arb.sv
rtl/common/imc_flush_seq.sv
