+incdir+dv/tb/router
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/common/ori_model_dpi_pkg.sv
dv/tb/router/ori_router_ctl_if.sv
dv/tb/router/ori_router_tb_pkg.sv
dv/tb/router/ori_router_harness.sv
dv/tb/router/tb.sv
