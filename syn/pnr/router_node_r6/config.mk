# Layout partition router_node_r6: ori_noc_router_node of router 6 (Local, East, South; SI AXI4)
# (syn/pnr/ori_pnr_hub_router_node.sv fixes the sensor hub's configuration and types). NoC clock.
ORI_PART := router_node_r6
export DESIGN_NAME        = ori_pnr_hub_router_node
export VERILOG_TOP_PARAMS = PortEn 5'b01101 Kind ori_pkg::EpSiAxi4
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
