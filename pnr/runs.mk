# Layout runs: one synthesis unit each, with its parameters.
# The full block is far past what one layout run takes, so each unit is laid
# out alone from the same config and constraints.

PNR_CONFIG := pnr/config.mk
PNR_SDC := syn/imc.sdc
PNR_RUNS := regs dn alloc base decomp comp mig meta up

# Units of the encryption engine, laid out the same way
PNR_RUNS += mee_regs mee_verify mee_sign mee_ctr mee_tag mee_rekey mee_dn mee_aes mee_up

# Core utilization of units whose port count sets the die, in percent
PNR_UTILIZATION_dn := 20
PNR_UTILIZATION_regs := 45
PNR_UTILIZATION_mee_regs := 30

# Halo of the macros in um, where their pins need more room than the default
PNR_HALO_mee_rekey := 4 4
PNR_HALO_mee_ctr := 4 4
PNR_HALO_mee_tag := 4 4

# Reduced sizes of the units past what one layout run takes
PNR_PARAMS_meta := META_ENTRIES=128
PNR_PARAMS_up := READ_TRACKERS=32 WRITE_TRACKERS=16
PNR_UTILIZATION_meta := 30
PNR_UTILIZATION_up := 30
PNR_PARAMS_mee_up := READ_TRACKERS=32
PNR_UTILIZATION_mee_up := 30
PNR_UTILIZATION_mee_dn := 30
