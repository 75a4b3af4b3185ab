# At most three of a set's four ways pinned, unbounded, at 64 entries and two MSHRs. The tags
# task proves the limit under the pipeline's pin grant contract, and the grant task proves
# that contract on the pipeline.
[tasks]
tags
grant

[options]
mode prove

[engines]
abc pdr

[script]
tags: read_slang --top imc_mee_ctr_pins_tags imc_mee_pkg.sv imc_mee_ctr_pkg.sv imc_ram_1r1w.sv imc_mee_ctr_tags.sv imc_mee_ctr_pins_tags.sv
grant: read_slang --top imc_mee_ctr_pins_grant imc_mee_pkg.sv imc_mee_ctr_pkg.sv imc_ram_1r1w.sv fakeregfile_64x64.sv imc_mee_ctr_tags.sv imc_mee_ctr_root.sv imc_mee_ctr_pipe.sv imc_mee_ctr_pins_grant.sv
tags: prep -top imc_mee_ctr_pins_tags
grant: prep -top imc_mee_ctr_pins_grant

[files]
../../rtl/mee/imc_mee_pkg.sv
../../rtl/mee/ctr/imc_mee_ctr_pkg.sv
../../rtl/common/imc_ram_1r1w.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/mee/ctr/imc_mee_ctr_tags.sv
../../rtl/mee/ctr/imc_mee_ctr_root.sv
../../rtl/mee/ctr/imc_mee_ctr_pipe.sv
imc_mee_ctr_pins_tags.sv
imc_mee_ctr_pins_grant.sv
