# Layout partition ni_mi: ori_noc_ni of the AXI4 MIs (endpoints 0 and 1, routers 1 and 2)
# (syn/pnr/ori_pnr_hub_ni.sv fixes the sensor hub's configuration and types). NoC clock (the NI
# behind its clock gate).
ORI_PART := ni_mi
export DESIGN_NAME        = ori_pnr_hub_ni
export VERILOG_TOP_PARAMS = Kind ori_pkg::EpMiAxi4
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
