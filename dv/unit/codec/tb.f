rtl/imc_pkg.sv
-f rtl/codec/codec.f
dv/unit/codec/tb_codec.sv
