+incdir+dv/tb/mi
-f dv/agents/ni/ni_agent.f
dv/agents/ni/ori_ni_axi_check.sv
dv/agents/ni/ori_ni_node.sv
dv/tb/mi/ori_mi_tb_pkg.sv
