+incdir+dv/agents/axi
dv/agents/axi/ori_axi_if.sv
dv/agents/axi/ori_axi_if_req_adapter.sv
dv/agents/axi/ori_axi_if_rsp_adapter.sv
dv/agents/axi/ori_axi_agent_pkg.sv
