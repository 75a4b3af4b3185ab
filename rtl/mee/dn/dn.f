rtl/mee/dn/imc_mee_dn_share.sv
rtl/mee/dn/imc_mee_dn_arb.sv
rtl/mee/dn/imc_mee_dn_rd.sv
rtl/mee/dn/imc_mee_dn_wr_ids.sv
rtl/mee/dn/imc_mee_dn_wr.sv
rtl/mee/dn/imc_mee_dn_axi.sv
