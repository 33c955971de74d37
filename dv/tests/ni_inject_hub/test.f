--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni.f
-f dv/agents/link/link.f
-f dv/agents/ni/ni_agent.f
-f dv/tb/ni/ni_tb.f
dv/tb/ni/tb_ni_flit_port.sv
-GCfgSel=2
-GNodeId=6
--top-module tb
