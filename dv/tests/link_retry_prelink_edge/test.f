--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f dv/agents/link/link.f
-f dv/tb/link_retry/link_retry_tb.f
dv/model/ori_model.cpp
dv/model/ori_model_rel.cpp
dv/model/ori_model_link.cpp
dv/model/ori_model_link_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
-GCfgIdx=0
-GLookahead=2
--top-module tb
