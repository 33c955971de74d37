--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/rel/rel.f
-f dv/tb/rel/rel_log.f
-GCfgIdx=2
-GRouterId=0
-GHasNi=0
-GHasMi=0
--top-module tb
