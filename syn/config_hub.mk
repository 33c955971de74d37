# config_hub.mk: OpenROAD-flow-scripts settings for the sensor-hub fabric (ori_noc_hub) on
# ASAP7, the configuration of the layout gate (make pnr). Used as
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=<repository>/syn/config_hub.mk WORK_HOME=<dir>
# (make synth in syn/synth.mk does this in build/synth).
# The sources are the list of rtl/ori_noc.f, expanded here; the clocks and every timing
# exception are in syn/ori_noc.sdc (picoseconds, the ASAP7 liberty unit).
# Memory macros: the RAM wrappers tile the arrays of at least 1,024 bits whose macro tiling
# is smaller than flops from the platform's register files (architecture, "Memories"; on the
# hub the SI write stores and R beat queues and the MI R buffers and W buffer data); every
# macro kind the wrappers choose from is given to the flow (syn/macros.mk), and synthesis
# keeps only those instantiated.

ORI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
# rtl/ori_noc.f expanded: nested -f lists followed, +incdir lines dropped (include directory
# below), paths made absolute. An empty result stops the flow.
ORI_VERILOG_FILES := $(shell cd $(ORI_ROOT) && ori_flist() { while read -r a b; do \
  case "$$a" in (-f) ori_flist < "$$b" ;; (+incdir*|//*|'') ;; (*) echo "$(ORI_ROOT)/$$a" ;; \
  esac; done; }; ori_flist < rtl/ori_noc.f)
$(if $(ORI_VERILOG_FILES),,$(error rtl/ori_noc.f gave no source files))

export PLATFORM    = asap7
export DESIGN_NAME = ori_noc_hub
export DESIGN_NICKNAME = ori_noc_hub

export VERILOG_FILES        = $(ORI_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(ORI_ROOT)/rtl/include
export SDC_FILE             = $(ORI_ROOT)/syn/ori_noc.sdc

# Synthesis: the slang front end reads the SystemVerilog as written; ABC is not run.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Hierarchical synthesis: every unit of more than SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents
# (routers, interfaces, crossings, the register unit) keeps its module, so that ABC's
# technology mapping runs per unit rather than on the whole flattened fabric; smaller modules
# are flattened into their parents. The timing run reads the hierarchy flattened.
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
# No adder mapping: the platform's adder cells are not used.
export ADDER_MAP_FILE :=

# Memory macros the RAM wrappers may instantiate
include $(ORI_ROOT)/syn/macros.mk
export ADDITIONAL_LEFS = $(ORI_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ORI_MACRO_LIBS)

# Timing at the slow and fast corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
