[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top imc_meta_lock_check imc_pkg.sv imc_fifo.sv imc_skid.sv imc_ram_1p.sv imc_meta_pkg.sv imc_meta_rams.sv imc_meta_place.sv imc_meta_lock.sv imc_meta_update.sv imc_meta_miss.sv imc_meta_entries.sv imc_meta_answer.sv imc_meta_cache.sv imc_meta_lock_check.sv
# Leave the outputs of the entry state, the RAMs, the placement, the field updates and the
# miss unit free, which only adds behaviours
cutpoint w:u_dut.u_entries.o_* w:u_dut.u_rams.o_* w:u_dut.u_place.o_* w:u_dut.u_update.o_* w:u_dut.u_miss.o_*
prep -top imc_meta_lock_check

[files]
../../rtl/imc_pkg.sv
../../rtl/common/imc_fifo.sv
../../rtl/common/imc_skid.sv
../../rtl/common/imc_ram_1p.sv
../../rtl/meta/imc_meta_pkg.sv
../../rtl/meta/imc_meta_rams.sv
../../rtl/meta/imc_meta_place.sv
../../rtl/meta/imc_meta_lock.sv
../../rtl/meta/imc_meta_update.sv
../../rtl/meta/imc_meta_miss.sv
../../rtl/meta/imc_meta_entries.sv
../../rtl/meta/imc_meta_answer.sv
../../rtl/meta/imc_meta_cache.sv
imc_meta_lock_check.sv
