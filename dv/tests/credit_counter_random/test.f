--timescale 1ns/1ps
-f dv/tb/common/cell_tb.f
dv/tb/common/ori_tb_credit_counter_if.sv
dv/tb/common/ori_tb_credit_counter_pkg.sv
dv/tests/credit_counter_random/tb.sv
--top-module tb
