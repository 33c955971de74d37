--timescale 1ns/1ps
-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/cdc/cdc.f
+incdir+dv/tb/cdc
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/cdc/ori_tb_cdc_chan_if.sv
dv/tb/cdc/ori_tb_cdc_axi_pkg.sv
dv/tb/cdc/ori_tb_cdc_axi_harness.sv
dv/tb/cdc/tb_cdc_quiesce.sv
-GEpIsManager=1
--top-module tb
