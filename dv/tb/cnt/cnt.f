+incdir+dv/tb/cnt
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/cnt/ori_cnt_if.sv
dv/tb/cnt/ori_cnt_tb_pkg.sv
dv/tb/cnt/tb_cnt.sv
