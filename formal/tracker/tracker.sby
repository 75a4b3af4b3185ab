# Same-line ordering of the upstream trackers, unbounded, at two read and two write trackers
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top tb_tracker_order imc_pkg.sv imc_fifo.sv imc_up_first.sv imc_up_arb.sv imc_up_wake.sv imc_up_park.sv imc_up_hazard.sv imc_up_read_wait.sv imc_up_wr_order.sv imc_up_rd_order.sv imc_up_rd_fwd.sv imc_tracker_rd.sv imc_tracker_wr.sv imc_up_order_check.sv tb_tracker_order.sv
prep -top tb_tracker_order

[files]
../../rtl/imc_pkg.sv
../../rtl/common/imc_fifo.sv
../../rtl/up/imc_up_first.sv
../../rtl/up/imc_up_arb.sv
../../rtl/up/imc_up_wake.sv
../../rtl/up/imc_up_park.sv
../../rtl/up/imc_up_hazard.sv
../../rtl/up/imc_up_read_wait.sv
../../rtl/up/imc_up_wr_order.sv
../../rtl/up/imc_up_rd_order.sv
../../rtl/up/imc_up_rd_fwd.sv
../../rtl/up/imc_tracker_rd.sv
../../rtl/up/imc_tracker_wr.sv
../../rtl/up/imc_up_order_check.sv
tb_tracker_order.sv
