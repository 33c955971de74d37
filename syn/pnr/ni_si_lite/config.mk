# Layout partition ni_si_lite: ori_noc_ni of the AXI4-Lite SI (endpoint 2, router 3)
# (syn/pnr/ori_pnr_hub_ni.sv fixes the sensor hub's configuration and types). NoC clock (the NI
# behind its clock gate).
ORI_PART := ni_si_lite
export DESIGN_NAME        = ori_pnr_hub_ni
export VERILOG_TOP_PARAMS = Kind ori_pkg::EpSiAxiLite
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
