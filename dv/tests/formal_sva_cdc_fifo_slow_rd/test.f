--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/cdc/cdc.f
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
+incdir+dv/formal
dv/formal/ori_cdc_fifo_sva_chk.sv
dv/tests/formal_sva_cdc_fifo/tb.sv
-GWrPeriodPs=2000
-GRdPeriodPs=10000
-GRdPhasePs=3300
--top-module tb
