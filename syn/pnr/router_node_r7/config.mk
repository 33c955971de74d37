# Layout partition router_node_r7: ori_noc_router_node of router 7 (Local, South, West; SI AXI4)
# (syn/pnr/ori_pnr_hub_router_node.sv fixes the sensor hub's configuration and types). NoC clock.
ORI_PART := router_node_r7
export DESIGN_NAME        = ori_pnr_hub_router_node
export VERILOG_TOP_PARAMS = PortEn 5'b11001 Kind ori_pkg::EpSiAxi4
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
