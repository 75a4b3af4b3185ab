rtl/mee/up/imc_mee_up_first.sv
rtl/mee/up/imc_mee_up_below.sv
rtl/mee/up/imc_mee_up_pick.sv
rtl/mee/up/imc_mee_up_grant.sv
rtl/mee/up/imc_mee_up_burst.sv
rtl/mee/up/imc_mee_up_region.sv
rtl/mee/up/imc_mee_up_hazard.sv
rtl/mee/up/imc_mee_up_track.sv
rtl/mee/up/imc_mee_up_issue.sv
rtl/mee/up/imc_mee_up_data.sv
rtl/mee/up/imc_mee_up_wpath.sv
rtl/mee/up/imc_mee_up_resp.sv
rtl/mee/up/imc_mee_up_park.sv
rtl/mee/up/imc_mee_up_axi.sv
