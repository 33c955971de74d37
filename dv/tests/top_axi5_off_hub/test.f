--timescale 1ns/1ps
--coverage-user
-f rtl/ori_noc.f
-f dv/env/top_env.f
dv/sim/verilator_sim.vlt
-CFLAGS -I$(ORI_ROOT)/dv/model
-CFLAGS -I$(ORI_ROOT)/sw
-LDFLAGS -lpthread
-GCfgSel=2
--top-module tb
