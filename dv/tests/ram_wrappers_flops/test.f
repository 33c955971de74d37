--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
dv/tb/tech/ori_tb_ram_check.sv
dv/tests/ram_wrappers_macro/tb.sv
--top-module tb
