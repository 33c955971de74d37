# Layout partition router_node: ori_router with its status node ori_noc_node
# (syn/pnr/ori_pnr_router_node.sv) at router position 1 of the sensor hub (ring router with
# the AXI4 MI of endpoint 0). NoC clock only.
ORI_PART := router_node
export DESIGN_NAME        = ori_pnr_router_node
export VERILOG_TOP_PARAMS = RouterId 1
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
