--timescale 1ns/1ps
-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/common/common.f
+incdir+dv/tb/common
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_cell_pkg.sv
dv/tb/common/ori_tb_fifo_if.sv
dv/tb/common/ori_tb_fifo_pkg.sv
dv/tests/fifo_random/tb.sv
--top-module tb
