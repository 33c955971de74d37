+incdir+dv/agents/link
dv/common/ori_tb_flit_pkg.sv
dv/common/ori_tb_cfg_pkg.sv
dv/agents/link/ori_link_if.sv
dv/agents/link/ori_link_agent_pkg.sv
