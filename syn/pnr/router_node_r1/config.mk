# Layout partition router_node_r1: ori_noc_router_node of routers 1 and 2 (Local, East, West; MI
# AXI4) (syn/pnr/ori_pnr_hub_router_node.sv fixes the sensor hub's configuration and types). NoC
# clock.
ORI_PART := router_node_r1
export DESIGN_NAME        = ori_pnr_hub_router_node
export VERILOG_TOP_PARAMS = PortEn 5'b10101 Kind ori_pkg::EpMiAxi4
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
