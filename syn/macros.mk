# macros.mk: the ASAP7 memory macros that the RAM wrappers (ori_tech_ram_1p_tiles,
# ori_tech_ram_2p_tiles) choose from, with their liberty and LEF files in the platform.
# Included by the flow settings (config_edge.mk, config_hub.mk: ADDITIONAL_LIBS and
# ADDITIONAL_LEFS; a macro a configuration does not use is left out by synthesis) and by the
# Makefile (make elab reads the liberty files, so that the macros are black boxes).
ORI_MACROS := fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ORI_MACRO_PLATFORM := $(FLOW_HOME)/platforms/asap7
ORI_MACRO_LIBS := $(foreach m,$(ORI_MACROS),$(ORI_MACRO_PLATFORM)/lib/NLDM/$(m).lib)
ORI_MACRO_LEFS := $(foreach m,$(ORI_MACROS),$(ORI_MACRO_PLATFORM)/lef/$(m).lef)
# The standard-cell library that holds the integrated clock-gate cell, which ori_tech_clkgate
# instantiates under SYNTHESIS; make elab reads it as black boxes like the macros.
ORI_CELL_LIBS := $(ORI_MACRO_PLATFORM)/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
