rtl/up/imc_up_first.sv
rtl/up/imc_up_arb.sv
rtl/up/imc_up_wake.sv
rtl/up/imc_up_park.sv
rtl/up/imc_up_burst.sv
rtl/up/imc_up_hazard.sv
rtl/up/imc_up_read_wait.sv
rtl/up/imc_up_wr_order.sv
rtl/up/imc_up_rd_order.sv
rtl/up/imc_up_rd_fwd.sv
rtl/up/imc_tracker_rd.sv
rtl/up/imc_tracker_wr.sv
rtl/up/imc_up_wbuf.sv
rtl/up/imc_up_rdata.sv
rtl/up/imc_up_order_check.sv
rtl/up/imc_up_axi.sv
