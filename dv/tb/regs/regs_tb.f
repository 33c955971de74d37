+incdir+dv/tb/regs
-f dv/agents/apb/apb_agent.f
dv/common/ori_model_dpi_pkg.sv
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_error_count.cpp
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
dv/tb/regs/ori_tb_node_if.sv
dv/tb/regs/ori_tb_chain_if.sv
dv/tb/regs/ori_tb_regs_ctl_if.sv
dv/tb/regs/ori_tb_regs_pkg.sv
