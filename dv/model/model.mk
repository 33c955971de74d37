# dv/model/model.mk: build rules of the reference model, for `include dv/model/model.mk` in
# the top Makefile (run from the repository root).
#   make model         self tests of the model (routing; counters and error capture, whose
#                      parity-check matrix is compared with the NumPy reference secded_ref.py;
#                      the link layer with retry; the AXI5 poison and data check),
#                      then a check that rtl/pkg/ori_route_tbl_pkg.sv is what the generator
#                      writes today
#   make tables        regenerate rtl/pkg/ori_route_tbl_pkg.sv and format it with Verible
# A Verilator build whose SystemVerilog imports the model's DPI-C functions lists
# $(ORI_MODEL_DPI_SRCS) as sources on its command line.
BUILD ?= build
ORI_MODEL_DIR := dv/model
ORI_MODEL_OUT := $(BUILD)/model
ORI_MODEL_CXX ?= g++
ORI_MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
ORI_MODEL_HDRS := $(ORI_MODEL_DIR)/ori_model.h
ORI_MODEL_SRCS := $(ORI_MODEL_DIR)/ori_model.cpp
ORI_MODEL_DPI_SRCS := $(ORI_MODEL_SRCS) $(ORI_MODEL_DIR)/ori_model_dpi.cpp \
    $(ORI_MODEL_DIR)/ori_model_axi.cpp $(ORI_MODEL_DIR)/ori_model_axi_dpi.cpp \
    $(ORI_MODEL_DIR)/ori_model_rel.cpp $(ORI_MODEL_DIR)/ori_model_rel_dpi.cpp \
    $(ORI_MODEL_DIR)/ori_model_link.cpp $(ORI_MODEL_DIR)/ori_model_link_dpi.cpp
ORI_MODEL_REL_HDRS := $(ORI_MODEL_HDRS) $(ORI_MODEL_DIR)/ori_model_rel.h
ORI_MODEL_LINK_HDRS := $(ORI_MODEL_REL_HDRS) $(ORI_MODEL_DIR)/ori_model_link.h
ORI_ROUTE_TBL_PKG := rtl/pkg/ori_route_tbl_pkg.sv
ORI_VERIBLE_FLAGS := --flagfile lint/verible_format.flags

.PHONY: model tables

$(ORI_MODEL_OUT)/ori_gen_tables: $(ORI_MODEL_DIR)/ori_gen_tables.cpp $(ORI_MODEL_SRCS) \
    $(ORI_MODEL_HDRS)
	@mkdir -p $(@D)
	$(ORI_MODEL_CXX) $(ORI_MODEL_CXXFLAGS) -o $@ $(ORI_MODEL_DIR)/ori_gen_tables.cpp \
	  $(ORI_MODEL_SRCS)

# The self test also calls the DPI-C functions, so it links ori_model_dpi.cpp.
$(ORI_MODEL_OUT)/ori_model_selftest: $(ORI_MODEL_DIR)/ori_model_selftest.cpp \
    $(ORI_MODEL_DPI_SRCS) $(ORI_MODEL_HDRS)
	@mkdir -p $(@D)
	$(ORI_MODEL_CXX) $(ORI_MODEL_CXXFLAGS) -o $@ $(ORI_MODEL_DIR)/ori_model_selftest.cpp \
	  $(ORI_MODEL_DPI_SRCS)

$(ORI_MODEL_OUT)/ori_model_rel_selftest: $(ORI_MODEL_DIR)/ori_model_rel_selftest.cpp \
    $(ORI_MODEL_DPI_SRCS) $(ORI_MODEL_REL_HDRS)
	@mkdir -p $(@D)
	$(ORI_MODEL_CXX) $(ORI_MODEL_CXXFLAGS) -o $@ $(ORI_MODEL_DIR)/ori_model_rel_selftest.cpp \
	  $(ORI_MODEL_DPI_SRCS)

$(ORI_MODEL_OUT)/ori_model_link_selftest: $(ORI_MODEL_DIR)/ori_model_link_selftest.cpp \
    $(ORI_MODEL_DPI_SRCS) $(ORI_MODEL_LINK_HDRS)
	@mkdir -p $(@D)
	$(ORI_MODEL_CXX) $(ORI_MODEL_CXXFLAGS) -o $@ $(ORI_MODEL_DIR)/ori_model_link_selftest.cpp \
	  $(ORI_MODEL_DPI_SRCS)

# Columns of the NumPy parity-check matrix (secded_ref.py, build_h) for the four codeword data
# widths of the shipped configurations; a missing Python or NumPy fails the target.
$(ORI_MODEL_OUT)/secded_cols.txt: $(ORI_MODEL_DIR)/secded_ref.py
	@mkdir -p $(@D)
	python3 -c "import sys; sys.path.insert(0, '$(ORI_MODEL_DIR)'); import secded_ref as s; \
	  [print(k, *[int(c) for c in s.build_h(k)[1]]) for k in (11, 13, 32, 64)]" > $@.tmp
	mv $@.tmp $@

$(ORI_MODEL_OUT)/ori_model_axi5_selftest: $(ORI_MODEL_DIR)/ori_model_axi5_selftest.cpp \
    $(ORI_MODEL_DIR)/ori_model_axi5.cpp $(ORI_MODEL_DIR)/ori_model_axi5.h
	@mkdir -p $(@D)
	$(ORI_MODEL_CXX) $(ORI_MODEL_CXXFLAGS) -o $@ $(ORI_MODEL_DIR)/ori_model_axi5_selftest.cpp \
	  $(ORI_MODEL_DIR)/ori_model_axi5.cpp

model: $(ORI_MODEL_OUT)/ori_model_selftest $(ORI_MODEL_OUT)/ori_model_rel_selftest \
    $(ORI_MODEL_OUT)/ori_model_axi5_selftest \
    $(ORI_MODEL_OUT)/ori_model_link_selftest $(ORI_MODEL_OUT)/secded_cols.txt \
    $(ORI_MODEL_OUT)/ori_gen_tables
	$(ORI_MODEL_OUT)/ori_model_selftest
	$(ORI_MODEL_OUT)/ori_model_rel_selftest $(ORI_MODEL_OUT)/secded_cols.txt
	$(ORI_MODEL_OUT)/ori_model_link_selftest
	$(ORI_MODEL_OUT)/ori_model_axi5_selftest
	@$(ORI_MODEL_OUT)/ori_gen_tables > $(ORI_MODEL_OUT)/ori_route_tbl_pkg.sv
	@verible-verilog-format $(ORI_VERIBLE_FLAGS) --inplace $(ORI_MODEL_OUT)/ori_route_tbl_pkg.sv
	@diff -q $(ORI_MODEL_OUT)/ori_route_tbl_pkg.sv $(ORI_ROUTE_TBL_PKG) \
	  || { echo "$(ORI_ROUTE_TBL_PKG) differs from the generator: run make tables"; exit 1; }

tables: $(ORI_MODEL_OUT)/ori_gen_tables
	$(ORI_MODEL_OUT)/ori_gen_tables > $(ORI_ROUTE_TBL_PKG)
	verible-verilog-format $(ORI_VERIBLE_FLAGS) --inplace $(ORI_ROUTE_TBL_PKG)
