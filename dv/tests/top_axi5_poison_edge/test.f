--timescale 1ns/1ps
--coverage-user
-f rtl/ori_noc.f
-f dv/env/top_env.f
-CFLAGS -I$(ORI_ROOT)/dv/model
-CFLAGS -I$(ORI_ROOT)/sw
-LDFLAGS -lpthread
-GCfgSel=0
--top-module tb
