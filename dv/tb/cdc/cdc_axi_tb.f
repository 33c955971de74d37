-Werror-USERFATAL
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/cdc/cdc.f
+incdir+dv/tb/cdc
dv/tb/common/ori_tb_error_count.cpp
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/cdc/ori_tb_cdc_chan_if.sv
dv/tb/cdc/ori_tb_cdc_axi_pkg.sv
dv/tb/cdc/ori_tb_cdc_axi_harness.sv
