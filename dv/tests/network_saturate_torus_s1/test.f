-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni.f
-f rtl/router/router.f
-f rtl/network/network.f
-f dv/tb/network/network_tb.f
-GCfgSel=7
--top-module tb
