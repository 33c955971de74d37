# Layout partition axi_cdc_mi_lite: ori_axi_cdc of the AXI4-Lite MI (endpoint 3)
# (syn/pnr/ori_pnr_hub_axi_cdc.sv fixes the sensor hub's configuration and types). Endpoint and
# NoC clocks.
ORI_PART := axi_cdc_mi_lite
export DESIGN_NAME        = ori_pnr_hub_axi_cdc
export VERILOG_TOP_PARAMS = EpIsManager 1 Lite 1
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
