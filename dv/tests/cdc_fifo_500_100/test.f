--timescale 1ns/1ps
-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/cdc/cdc.f
+incdir+dv/tb/cdc
dv/tb/common/ori_tb_error_count.cpp
+incdir+dv/tb/common
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_cell_pkg.sv
dv/tb/cdc/ori_tb_cdc_fifo_if.sv
dv/tb/cdc/ori_tb_cdc_fifo_pkg.sv
dv/tb/cdc/tb_cdc_fifo.sv
-GWrPeriodPs=2000
-GRdPeriodPs=10000
-GWrMhz=500
-GRdMhz=100
--top-module tb
