--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
+incdir+dv/formal
dv/formal/ori_fifo_sva_chk.sv
dv/formal/ori_fifo_fv.sv
dv/tests/formal_sva_fifo/tb.sv
-GDepth=4
--top-module tb
