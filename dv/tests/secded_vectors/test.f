--timescale 1ns/1ps
-f dv/tb/common/cell_tb.f
dv/tb/common/ori_tb_secded_if.sv
dv/tb/common/ori_tb_secded_pkg.sv
dv/tests/secded_vectors/tb.sv
--top-module tb
