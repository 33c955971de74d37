# Layout partition axi_cdc_si: ori_axi_cdc of the SIs (endpoints 2, 4 and 5)
# (syn/pnr/ori_pnr_hub_axi_cdc.sv fixes the sensor hub's configuration and types). Endpoint and
# NoC clocks.
ORI_PART := axi_cdc_si
export DESIGN_NAME        = ori_pnr_hub_axi_cdc
export VERILOG_TOP_PARAMS = EpIsManager 0 Lite 0
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
