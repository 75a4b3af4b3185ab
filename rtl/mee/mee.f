rtl/mee/imc_mee_pkg.sv
-f rtl/mee/common.f
-f rtl/mee/hash/hash.f
-f rtl/mee/aes/aes.f
-f rtl/mee/up/up.f
-f rtl/mee/ctr/ctr.f
-f rtl/mee/tag/tag.f
-f rtl/mee/rekey/rekey.f
-f rtl/mee/dn/dn.f
-f rtl/mee/regs/regs.f
rtl/mee/imc_mee_top.sv
