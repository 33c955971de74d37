--timescale 1ns/1ps
-f dv/tb/common/cell_tb.f
dv/tb/common/ori_tb_rr_arb_if.sv
dv/tb/common/ori_tb_rr_arb_pkg.sv
dv/tests/rr_arb_random/tb.sv
--top-module tb
