-f dv/agents/axi/axi_agent.f
-f dv/agents/ni/ni_agent.f
+incdir+dv/tb/si
dv/common/ori_axi_checker.sv
dv/tb/si/ori_si_tb_if.sv
dv/tb/si/ori_si_tb_pkg.sv
dv/tb/si/tb_si.sv
