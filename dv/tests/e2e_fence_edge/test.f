--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/router/router.f
-f rtl/network/network.f
-f rtl/ni/ni.f
-f rtl/ni/ni_si.f
-f rtl/ni/ni_mi.f
-f dv/tb/e2e/e2e_tb.f
-GCfgSel=0
--top-module tb
