+incdir+dv/tb/rel
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/common/ori_tb_flit_pkg.sv
dv/common/ori_model_rel_dpi_pkg.sv
dv/model/ori_model.cpp
dv/model/ori_model_rel.cpp
dv/model/ori_model_rel_dpi.cpp
dv/tb/rel/ori_rel_log_if.sv
dv/tb/rel/ori_rel_log_pkg.sv
dv/tb/rel/tb_rel_log.sv
