+incdir+dv/tb/router
dv/common/ori_model_dpi_pkg.sv
dv/tb/router/ori_router_ctl_if.sv
dv/tb/router/ori_router_tb_pkg.sv
dv/tb/router/ori_router_harness.sv
dv/tb/router/tb.sv
