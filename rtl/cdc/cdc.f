rtl/cdc/ori_cdc_fifo.sv
rtl/cdc/ori_axi_cdc.sv
rtl/cdc/ori_apb_cdc.sv
