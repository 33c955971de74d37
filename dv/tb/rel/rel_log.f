+incdir+dv/tb/rel
dv/common/ori_tb_flit_pkg.sv
dv/tb/rel/ori_rel_log_if.sv
dv/tb/rel/ori_rel_log_pkg.sv
dv/tb/rel/tb_rel_log.sv
