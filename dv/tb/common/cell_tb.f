-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
+incdir+dv/tb/common
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_cell_pkg.sv
