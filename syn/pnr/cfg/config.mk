# Layout partition cfg: the register unit, ori_apb_cdc and ori_cfg (syn/pnr/ori_pnr_cfg.sv).
# Configuration and NoC clocks.
ORI_PART := cfg
export DESIGN_NAME = ori_pnr_cfg
# A small block: the utilization leaves room for the pins of its boundary.
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
