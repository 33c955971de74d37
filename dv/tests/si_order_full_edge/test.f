--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni.f
-f rtl/ni/ni_si.f
-f dv/tb/si/si_tb.f
-GCfgSel=0
-GNodeId=9
-GLite=0
--top-module tb
