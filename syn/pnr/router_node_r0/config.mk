# Layout partition router_node_r0: ori_noc_router_node of router 0 (East, South, West; no
# endpoint) (syn/pnr/ori_pnr_hub_router_node.sv fixes the sensor hub's configuration and types).
# NoC clock.
ORI_PART := router_node_r0
export DESIGN_NAME        = ori_pnr_hub_router_node
export VERILOG_TOP_PARAMS = PortEn 5'b11100 Kind ori_pkg::EpNone
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
