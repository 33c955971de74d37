# block.mk: flow settings shared by every layout partition of the sensor hub (make pnr,
# syn/pnr.mk). Included by syn/pnr/<partition>/config.mk after it has set ORI_PART (the
# folder name), DESIGN_NAME (the partition's top module) and, where needed,
# VERILOG_TOP_PARAMS. The partition's SDC is syn/pnr/<partition>/<partition>.sdc.
ORI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORI_PNR_DIR := $(ORI_ROOT)/syn/pnr
# rtl/ori_noc.f expanded as in config_hub.mk, then the partition wrappers of syn/pnr.
ORI_VERILOG_FILES := $(shell cd $(ORI_ROOT) && ori_flist() { while read -r a b; do \
  case "$$a" in (-f) ori_flist < "$$b" ;; (+incdir*|//*|'') ;; (*) echo "$(ORI_ROOT)/$$a" ;; \
  esac; done; }; ori_flist < rtl/ori_noc.f)
$(if $(ORI_VERILOG_FILES),,$(error rtl/ori_noc.f gave no source files))
$(if $(ORI_PART),,$(error ORI_PART is not set by the partition settings))

export PLATFORM        = asap7
# Results of a partition go where the top level's BLOCKS mechanism looks for them.
export DESIGN_NICKNAME = ori_noc_hub_$(ORI_PART)

export VERILOG_FILES        = $(ORI_VERILOG_FILES) $(wildcard $(ORI_PNR_DIR)/*.sv)
export VERILOG_INCLUDE_DIRS = $(ORI_ROOT)/rtl/include
export SDC_FILE             = $(ORI_PNR_DIR)/$(ORI_PART)/$(ORI_PART).sdc

# Synthesis as in make synth (config_hub.mk): slang front end, no ABC pre-mapping,
# hierarchical mapping per unit above SYNTH_MINIMUM_KEEP_SIZE.
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export ADDER_MAP_FILE :=

# Memory macros the RAM wrappers may instantiate (architecture, "Memories")
include $(ORI_ROOT)/syn/macros.mk
export ADDITIONAL_LEFS = $(ORI_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ORI_MACRO_LIBS)

# Sign-off corners: WC (setup) and BC (hold)
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO = 2 2
