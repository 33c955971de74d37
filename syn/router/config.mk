# config.mk: OpenROAD-flow-scripts settings for the router synthesis wrapper
# (syn/router/ori_syn_router.sv): one edge-compute router (router 5, all five ports) with the
# link layer with retry on (ORI_LINK_RETRY = 1) or off (0), synthesized flat for its cell
# count (make synth-router in syn/synth.mk; synthesis only, no floorplan).
ORI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORI_LINK_RETRY ?= 1
# rtl/ori_noc.f expanded as in config_edge.mk, then the wrapper and its package.
ORI_VERILOG_FILES := $(shell cd $(ORI_ROOT) && ori_flist() { while read -r a b; do \
  case "$$a" in (-f) ori_flist < "$$b" ;; (+incdir*|//*|'') ;; (*) echo "$(ORI_ROOT)/$$a" ;; \
  esac; done; }; ori_flist < rtl/ori_noc.f)
$(if $(ORI_VERILOG_FILES),,$(error rtl/ori_noc.f gave no source files))

export PLATFORM           = asap7
export DESIGN_NAME        = ori_syn_router
export DESIGN_NICKNAME    = ori_syn_router_lr$(ORI_LINK_RETRY)
export VERILOG_TOP_PARAMS = LinkRetry $(ORI_LINK_RETRY) RouterId 5

export VERILOG_FILES        = $(ORI_VERILOG_FILES) \
  $(ORI_ROOT)/syn/router/ori_syn_router_cfg_pkg.sv $(ORI_ROOT)/syn/router/ori_syn_router.sv
export VERILOG_INCLUDE_DIRS = $(ORI_ROOT)/rtl/include
export SDC_FILE             = $(ORI_ROOT)/syn/router/router.sdc

# Synthesis as in make synth (config_edge.mk), but flat: one router is one unit.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE :=
