--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/rel/rel.f
-f dv/tb/cnt/cnt.f
-GCfgIdx=2
-GRouterId=0
--top-module tb
