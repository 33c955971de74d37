--timescale 1ns/1ps
-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/cdc/tb_cdc_rst_sync.sv
--top-module tb
