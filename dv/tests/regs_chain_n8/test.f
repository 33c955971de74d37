--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/regs/regs.f
-f dv/tb/regs/regs_tb.f
dv/tb/regs/tb_regs_chain.sv
-GCfgSel=2
--top-module tb
