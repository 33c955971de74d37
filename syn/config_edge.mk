# config_edge.mk: OpenROAD-flow-scripts settings for the edge-compute fabric (ori_noc_edge, XY
# routing) on ASAP7, for synthesis and timing of the main configuration (make synth). Used as
#   make -C $(FLOW_HOME) DESIGN_CONFIG=<repository>/syn/config_edge.mk
# The sources are the list of rtl/ori_noc.f, expanded here; the clocks and every timing
# exception are in syn/ori_noc.sdc (picoseconds, the ASAP7 liberty unit).
# Memory macro: the SI pending-write store holds 128 AW requests (8 MIs x 16 outstanding), above
# 4,096 bits, and maps to the platform's 1R1W register file fakeregfile_128x64 (architecture,
# "Memories"): one macro for the 63-bit request of the current RTL, two side by side for the
# 67-bit request with the write sequence number of the NI specification.

ORI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
# rtl/ori_noc.f expanded: nested -f lists followed, +incdir lines dropped (include directory
# below), paths made absolute. An empty result stops the flow.
ORI_VERILOG_FILES := $(shell cd $(ORI_ROOT) && ori_flist() { while read -r a b; do \
  case "$$a" in (-f) ori_flist < "$$b" ;; (+incdir*|//*|'') ;; (*) echo "$(ORI_ROOT)/$$a" ;; \
  esac; done; }; ori_flist < rtl/ori_noc.f)
$(if $(ORI_VERILOG_FILES),,$(error rtl/ori_noc.f gave no source files))

export PLATFORM    = asap7
export DESIGN_NAME = ori_noc_edge
export DESIGN_NICKNAME = ori_noc_edge

export VERILOG_FILES        = $(ORI_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(ORI_ROOT)/rtl/include
export SDC_FILE             = $(ORI_ROOT)/syn/ori_noc.sdc

# Synthesis: the slang front end reads the SystemVerilog as written; ABC is not run.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# No adder mapping: the platform's adder cells are not used.
export ADDER_MAP_FILE :=

# Memory macros (the PLATFORM_DIR of the platform's own settings)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Timing at the slow and fast corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
