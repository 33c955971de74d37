+incdir+rtl/include
+incdir+dv/agents/ni
+incdir+dv/tb/network
-f dv/agents/ni/ni_agent.f
dv/common/ori_model_dpi_pkg.sv
dv/common/ori_model_rel_dpi_pkg.sv
dv/tb/network/ori_net_cfg_pkg.sv
dv/tb/network/ori_net_mon_if.sv
dv/tb/network/ori_net_gate_if.sv
dv/tb/network/ori_net_tb_pkg.sv
dv/tb/network/ori_net_harness.sv
dv/tb/network/ori_net_err_inj.sv
dv/tb/network/tb.sv
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
dv/model/ori_model_rel.cpp
dv/model/ori_model_rel_dpi.cpp
-CFLAGS -I$ORI_ROOT/dv/model
