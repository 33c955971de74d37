+incdir+dv/agents/ni
dv/agents/ni/ori_ni_if.sv
dv/agents/ni/ori_ni_ctl_if.sv
dv/agents/ni/ori_ni_if_adapter.sv
dv/agents/ni/ori_ni_agent_pkg.sv
