--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/rel/rel.f
-f dv/tb/rel/rel_log.f
-GCfgIdx=0
-GRouterId=5
-GHasNi=1
-GHasMi=1
--top-module tb
