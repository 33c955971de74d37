--timescale 1ns/1ps
-f rtl/ori_noc.f
-f dv/tb/regs/regs_tb.f
dv/tb/regs/tb_regs_top.sv
-GHub=1
--top-module tb
