# Layout partition router_node_r3: ori_noc_router_node of router 3 (Local, East, West; SI
# AXI4-Lite) (syn/pnr/ori_pnr_hub_router_node.sv fixes the sensor hub's configuration and types).
# NoC clock.
ORI_PART := router_node_r3
export DESIGN_NAME        = ori_pnr_hub_router_node
export VERILOG_TOP_PARAMS = PortEn 5'b10101 Kind ori_pkg::EpSiAxiLite
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
