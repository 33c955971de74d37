# Layout partition axi_cdc_mi: ori_axi_cdc of the AXI4 MIs (endpoints 0 and 1)
# (syn/pnr/ori_pnr_hub_axi_cdc.sv fixes the sensor hub's configuration and types). Endpoint and
# NoC clocks.
ORI_PART := axi_cdc_mi
export DESIGN_NAME        = ori_pnr_hub_axi_cdc
export VERILOG_TOP_PARAMS = EpIsManager 1 Lite 0
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
