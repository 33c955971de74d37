# config.mk: OpenROAD-flow-scripts settings for the MI synthesis wrapper (syn/mi/ori_syn_mi.sv):
# one sensor-hub MI with its NI flit port at router ORI_MI_NODE (1 or 2: AXI4, the default 1;
# 5 with ORI_MI_LITE = 1: AXI4-Lite), synthesized as make synth synthesizes the hub
# (config_hub.mk: hierarchical, every module above 2,000 NAND2 equivalents kept), for its
# cells per submodule (make synth-mi in syn/synth.mk; synthesis only, no floorplan).
ORI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORI_MI_NODE ?= 1
ORI_MI_LITE ?= 0
# rtl/ori_noc.f expanded as in config_hub.mk, then the wrapper.
ORI_VERILOG_FILES := $(shell cd $(ORI_ROOT) && ori_flist() { while read -r a b; do \
  case "$$a" in (-f) ori_flist < "$$b" ;; (+incdir*|//*|'') ;; (*) echo "$(ORI_ROOT)/$$a" ;; \
  esac; done; }; ori_flist < rtl/ori_noc.f)
$(if $(ORI_VERILOG_FILES),,$(error rtl/ori_noc.f gave no source files))

export PLATFORM           = asap7
export DESIGN_NAME        = ori_syn_mi
export DESIGN_NICKNAME    = ori_syn_mi_r$(ORI_MI_NODE)
export VERILOG_TOP_PARAMS = NodeId $(ORI_MI_NODE) Lite $(ORI_MI_LITE)

export VERILOG_FILES        = $(ORI_VERILOG_FILES) $(ORI_ROOT)/syn/mi/ori_syn_mi.sv
export VERILOG_INCLUDE_DIRS = $(ORI_ROOT)/rtl/include
export SDC_FILE             = $(ORI_ROOT)/syn/mi/mi.sdc

# Synthesis as in make synth (config_hub.mk).
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export ADDER_MAP_FILE :=

# Memory macros the RAM wrappers may instantiate (architecture, "Memories")
include $(ORI_ROOT)/syn/macros.mk
export ADDITIONAL_LEFS = $(ORI_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ORI_MACRO_LIBS)
