rtl/imc_pkg.sv
-f rtl/common/common.f
-f rtl/codec/codec.f
-f rtl/base/base.f
-f rtl/up/up.f
-f rtl/meta/meta.f
-f rtl/alloc/alloc.f
-f rtl/mig/mig.f
-f rtl/dn/dn.f
-f rtl/regs/regs.f
rtl/imc_top.sv
