+incdir+dv/tb/ni
dv/tb/ni/ori_ni_tb_if.sv
dv/tb/ni/ori_ni_tb_pkg.sv
