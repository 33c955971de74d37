+incdir+dv/agents/axi
dv/common/ori_model_axi5_dpi_pkg.sv
dv/agents/axi/ori_axi_if.sv
dv/agents/axi/ori_axi_if_req_adapter.sv
dv/agents/axi/ori_axi_if_rsp_adapter.sv
dv/agents/axi/ori_axi_agent_pkg.sv
dv/model/ori_model_axi5.cpp
dv/model/ori_model_axi5_dpi.cpp
