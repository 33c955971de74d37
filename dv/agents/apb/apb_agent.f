+incdir+dv/agents/apb
dv/agents/apb/ori_apb_if.sv
dv/agents/apb/ori_apb_if_adapter.sv
dv/agents/apb/ori_apb_agent_pkg.sv
