dv/coverage/imc_cover.sv
dv/coverage/imc_cover_bind.sv
