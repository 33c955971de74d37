# Layout partition ni_si: ori_noc_ni of the AXI4 SIs (endpoints 4 and 5, routers 6 and 7)
# (syn/pnr/ori_pnr_hub_ni.sv fixes the sensor hub's configuration and types). NoC clock (the NI
# behind its clock gate).
ORI_PART := ni_si
export DESIGN_NAME        = ori_pnr_hub_ni
export VERILOG_TOP_PARAMS = Kind ori_pkg::EpSiAxi4
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
