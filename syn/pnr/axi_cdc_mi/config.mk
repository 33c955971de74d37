# Layout partition axi_cdc_mi: the AXI4 clock crossing of an MI (syn/pnr/ori_pnr_axi_cdc.sv,
# EpIsManager = 1, Lite = 0; endpoints 0 and 1 at routers 1 and 2). Endpoint and NoC clocks.
ORI_PART := axi_cdc_mi
export DESIGN_NAME        = ori_pnr_axi_cdc
export VERILOG_TOP_PARAMS = EpIsManager 1 Lite 0
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
