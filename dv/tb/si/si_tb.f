-f dv/agents/axi/axi_agent.f
-f dv/agents/ni/ni_agent.f
+incdir+dv/tb/si
dv/common/ori_axi_checker.sv
dv/agents/ni/ori_ni_axi_check.sv
dv/agents/ni/ori_ni_node.sv
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/si/ori_si_tb_pkg.sv
dv/tb/si/tb_si.sv
