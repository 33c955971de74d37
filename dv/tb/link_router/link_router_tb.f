+incdir+dv/tb/link_router
+incdir+dv/tb/link_retry
+incdir+dv/tb/router
dv/common/ori_model_dpi_pkg.sv
dv/common/ori_model_link_dpi_pkg.sv
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_error_count.cpp
dv/tb/router/ori_router_ctl_if.sv
dv/tb/router/ori_router_tb_pkg.sv
dv/tb/link_retry/ori_lr_cfg_pkg.sv
dv/tb/link_retry/ori_lr_if.sv
dv/tb/link_retry/ori_lr_tb_pkg.sv
dv/tb/link_router/ori_lrr_if.sv
dv/tb/link_router/ori_lrr_tb_pkg.sv
dv/tb/link_router/tb.sv
