--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni.f
-f rtl/ni/ni_si.f
-f dv/tb/si/si_tb.f
-GCfgSel=2
-GNodeId=6
-GLite=0
--top-module tb
