-f rtl/imc.f
dv/unit/system/tb_system.sv
