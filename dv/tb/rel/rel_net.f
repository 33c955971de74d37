+incdir+rtl/include
+incdir+dv/agents/ni
+incdir+dv/tb/rel
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
-f dv/agents/ni/ni_agent.f
dv/common/ori_tb_flit_pkg.sv
dv/common/ori_model_dpi_pkg.sv
dv/tb/network/ori_net_cfg_pkg.sv
dv/tb/network/ori_net_mon_if.sv
dv/tb/rel/ori_rel_net_if.sv
dv/tb/rel/ori_rel_net_pkg.sv
dv/tb/network/ori_net_harness.sv
dv/tb/rel/tb_rel_net.sv
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
