--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni.f
-f rtl/router/router.f
-f dv/agents/link/link.f
-f dv/tb/router/router_tb.f
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
-GCfgIdx=0
-GRouterId=5
--top-module tb
