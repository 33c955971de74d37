# Layout partition ni_mi_lite: ori_noc_ni of the AXI4-Lite MI (endpoint 3, router 5)
# (syn/pnr/ori_pnr_hub_ni.sv fixes the sensor hub's configuration and types). NoC clock (the NI
# behind its clock gate).
ORI_PART := ni_mi_lite
export DESIGN_NAME        = ori_pnr_hub_ni
export VERILOG_TOP_PARAMS = Kind ori_pkg::EpMiAxiLite
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
