--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ni/ni_mi.f
-f dv/agents/axi/axi_agent.f
dv/common/ori_axi_checker.sv
dv/common/ori_model_axi_dpi_pkg.sv
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/model/ori_model_axi.cpp
dv/model/ori_model_axi_dpi.cpp
-f dv/tb/mi/mi_tb.f
dv/tb/mi/tb.sv
-GCfgSel=0
-GNodeId=0
--top-module tb
