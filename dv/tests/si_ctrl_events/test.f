--timescale 1ns/1ps
-f rtl/pkg/pkg.f
rtl/ni/ori_ni_si_ctrl.sv
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tests/si_ctrl_events/tb.sv
--top-module tb
