# Layout partition cfg: the register unit ori_noc_cfg (ori_apb_cdc, ori_cfg, the configuration
# domain's reset synchronizer; syn/pnr/ori_pnr_hub_cfg.sv fixes the sensor hub's configuration and
# types). Configuration and NoC clocks.
ORI_PART := cfg
export DESIGN_NAME = ori_pnr_hub_cfg
# A small block: the utilization leaves room for the pins of its boundary.
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))/../block.mk
