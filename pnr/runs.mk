# Layout runs: one block each, with its top, file list and parameters.
# The full block is far past what one layout run takes, so each unit is laid
# out alone from the same config and constraints.

PNR_CONFIG := pnr/config.mk
PNR_SDC := syn/imc.sdc
PNR_RUNS := regs dn alloc base decomp comp mig meta up

PNR_TOP_regs := imc_regs
PNR_TOP_dn := imc_dn_axi
PNR_TOP_alloc := imc_alloc
PNR_TOP_base := imc_base_cache
PNR_TOP_decomp := imc_decomp
PNR_TOP_comp := imc_comp
PNR_TOP_mig := imc_mig
PNR_TOP_meta := imc_meta_cache
PNR_TOP_up := imc_up_axi

PNR_LIST_regs := rtl/regs/regs.f
PNR_LIST_dn := rtl/dn/dn.f
PNR_LIST_alloc := rtl/alloc/alloc.f
PNR_LIST_base := rtl/base/base.f
PNR_LIST_decomp := rtl/codec/codec.f
PNR_LIST_comp := rtl/codec/codec.f
PNR_LIST_mig := rtl/mig/mig.f
PNR_LIST_meta := rtl/meta/meta.f
PNR_LIST_up := rtl/up/up.f

# Core utilization of units whose port count sets the die, in percent
PNR_UTILIZATION_dn := 20
PNR_UTILIZATION_regs := 45

# Reduced sizes of the units past what one layout run takes
PNR_PARAMS_meta := META_ENTRIES=128
PNR_PARAMS_up := READ_TRACKERS=32 WRITE_TRACKERS=16
PNR_UTILIZATION_meta := 30
PNR_UTILIZATION_up := 30
