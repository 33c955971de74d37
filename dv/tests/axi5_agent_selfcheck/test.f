--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f dv/agents/axi/axi_agent.f
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tests/axi5_agent_selfcheck/tb.sv
--top-module tb
