-f dv/agents/axi/axi_agent.f
-f dv/agents/ni/ni_agent.f
+incdir+dv/tb/si
+incdir+dv/tb/e2e
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/common/ori_axi_checker.sv
dv/common/ori_model_axi_dpi_pkg.sv
dv/agents/ni/ori_ni_axi_check.sv
dv/agents/ni/ori_ni_node.sv
dv/agents/ni/ori_ni_fabric.sv
dv/tb/si/ori_si_tb_pkg.sv
dv/tb/e2e/ori_e2e_ctl_if.sv
dv/tb/e2e/ori_e2e_tb_pkg.sv
dv/tb/e2e/ori_e2e_ovt_mon.sv
dv/tb/e2e/tb_e2e.sv
dv/model/ori_model_axi.cpp
dv/model/ori_model_axi_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
