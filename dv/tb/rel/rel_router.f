+incdir+dv/tb/rel
dv/common/ori_model_dpi_pkg.sv
dv/tb/router/ori_router_ctl_if.sv
dv/tb/rel/ori_rel_inj_if.sv
dv/tb/rel/ori_rel_router_pkg.sv
dv/tb/rel/tb_rel_router.sv
