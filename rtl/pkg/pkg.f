+incdir+rtl/include
rtl/pkg/ori_pkg.sv
rtl/pkg/ori_cfg_pkg.sv
rtl/pkg/ori_route_tbl_pkg.sv
rtl/pkg/ori_strap_pkg.sv
