--timescale 1ns/1ps
-f dv/tb/common/cell_tb.f
dv/tb/common/ori_tb_fifo_if.sv
dv/tb/common/ori_tb_fifo_pkg.sv
dv/tests/fifo_random/tb.sv
--top-module tb
