-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/cdc/cdc.f
-f rtl/ni/ni.f
-f rtl/ni/ni_mi.f
-f rtl/ni/ni_si.f
-f rtl/router/router.f
-f rtl/network/network.f
-f rtl/rel/rel.f
-f rtl/regs/regs.f
-f rtl/top/top.f
