+incdir+dv/env
+incdir+dv/common
-f dv/agents/axi/axi_agent.f
-f dv/agents/apb/apb_agent.f
dv/common/ori_model_dpi_pkg.sv
dv/common/ori_model_axi_dpi_pkg.sv
dv/common/ori_axi_checker.sv
dv/common/ori_drv_dpi_pkg.sv
dv/common/ori_model_rel_dpi_pkg.sv
dv/common/ori_model_link_dpi_pkg.sv
dv/common/ori_tb_flit_pkg.sv
+incdir+dv/tb/regs
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/regs/ori_tb_node_if.sv
dv/tb/regs/ori_tb_chain_if.sv
dv/tb/regs/ori_tb_regs_ctl_if.sv
dv/tb/regs/ori_tb_regs_pkg.sv
dv/env/ori_top_ctl_if.sv
dv/env/ori_top_hook_probe_pkg.sv
dv/env/ori_top_gate_probe.sv
dv/env/ori_top_rst_probe.sv
dv/env/ori_top_env_pkg.sv
dv/env/ori_top_port.sv
dv/env/ori_top_noc_probe.sv
dv/env/ori_top_vc_occ_mon.sv
dv/env/ori_top_harness.sv
dv/env/tb_top.sv
dv/tb/common/ori_tb_error_count.cpp
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
dv/model/ori_model_axi.cpp
dv/model/ori_model_axi_dpi.cpp
dv/model/ori_model_rel.cpp
dv/model/ori_model_rel_dpi.cpp
dv/model/ori_model_link.cpp
dv/model/ori_model_link_dpi.cpp
sw/ori_noc_drv.c
sw/ori_noc_topo.c
sw/ori_noc_rel.c
sw/dpi/ori_noc_drv_dpi.c
