rtl/dn/imc_dn_share.sv
rtl/dn/imc_dn_epoch.sv
rtl/dn/imc_dn_rd_arb.sv
rtl/dn/imc_dn_wr_arb.sv
rtl/dn/imc_dn_resp.sv
rtl/dn/imc_dn_axi.sv
