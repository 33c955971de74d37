-f dv/tb/common/cell_tb.f
-f rtl/cdc/cdc.f
+incdir+dv/tb/cdc
dv/tb/cdc/ori_tb_cdc_fifo_if.sv
dv/tb/cdc/ori_tb_cdc_fifo_pkg.sv
dv/tb/cdc/tb_cdc_fifo.sv
