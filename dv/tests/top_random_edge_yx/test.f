--timescale 1ns/1ps
--coverage-user
-f rtl/ori_noc.f
-f dv/tech/macro_models.f
-f dv/env/top_env.f
-CFLAGS -I$(ORI_ROOT)/dv/model
-CFLAGS -I$(ORI_ROOT)/sw
-LDFLAGS -lpthread
-GCfgSel=1
--top-module tb
