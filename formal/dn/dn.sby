[tasks]
routing
progress

[options]
routing: mode prove
routing: depth 12
progress: mode prove

[engines]
routing: smtbmc yices
progress: abc pdr

[script]
routing: read_slang --top imc_dn_formal imc_pkg.sv fakeregfile_128x64.sv imc_ram_1r1w.sv imc_fifo.sv imc_dn_share.sv imc_dn_epoch.sv imc_dn_rd_arb.sv imc_dn_wr_arb.sv imc_dn_resp.sv imc_dn_axi.sv imc_dn_formal.sv
progress: read_slang -D PROGRESS --top imc_dn_formal imc_pkg.sv fakeregfile_128x64.sv imc_ram_1r1w.sv imc_fifo.sv imc_dn_share.sv imc_dn_epoch.sv imc_dn_rd_arb.sv imc_dn_wr_arb.sv imc_dn_resp.sv imc_dn_axi.sv imc_dn_formal.sv
prep -top imc_dn_formal

[files]
../../rtl/imc_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/common/imc_ram_1r1w.sv
../../rtl/common/imc_fifo.sv
../../rtl/dn/imc_dn_share.sv
../../rtl/dn/imc_dn_epoch.sv
../../rtl/dn/imc_dn_rd_arb.sv
../../rtl/dn/imc_dn_wr_arb.sv
../../rtl/dn/imc_dn_resp.sv
../../rtl/dn/imc_dn_axi.sv
imc_dn_formal.sv
