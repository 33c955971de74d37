+incdir+dv/tb/ni
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/ni/ori_ni_tb_if.sv
dv/tb/ni/ori_ni_tb_pkg.sv
