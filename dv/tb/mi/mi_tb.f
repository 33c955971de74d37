+incdir+dv/tb/mi
dv/tb/mi/ori_mi_flit_if.sv
dv/tb/mi/ori_mi_ctl_if.sv
dv/tb/mi/ori_mi_tb_pkg.sv
