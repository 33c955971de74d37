# sw/sw.mk: build rules of the C driver, for `include sw/sw.mk` in the top Makefile (run from
# the repository root).
#   make sw   builds the driver as a static library, compiles the DPI bridge (C11, and as C++
#             the way Verilator compiles it), then runs the host self tests against the fake
#             register file (bring-up, chain, regions, tables; interrupt service, error logs,
#             injection, counters, quiesce, timeouts) and the comparison of the computed
#             up-down tables with the C++ reference model; each prints "N passed, N failed"
#             and fails the target on any failure.
# A Verilator build that imports dv/common/ori_drv_dpi_pkg.sv lists $(ORI_SW_DPI_SRCS) as
# sources and adds -CFLAGS -I$(CURDIR)/sw.
BUILD ?= build
ORI_SW_DIR := sw
ORI_SW_OUT := $(BUILD)/sw
ORI_SW_CC ?= gcc
ORI_SW_CXX ?= g++
ORI_SW_CFLAGS := -std=c11 -Wall -Wextra -Werror -O2 -I$(ORI_SW_DIR)
ORI_SW_HDRS := $(ORI_SW_DIR)/ori_noc_drv.h $(ORI_SW_DIR)/ori_regs.h
ORI_SW_SRCS := $(ORI_SW_DIR)/ori_noc_drv.c $(ORI_SW_DIR)/ori_noc_topo.c $(ORI_SW_DIR)/ori_noc_rel.c
ORI_SW_OBJS := $(patsubst $(ORI_SW_DIR)/%.c,$(ORI_SW_OUT)/%.o,$(ORI_SW_SRCS))
ORI_SW_DPI_SRCS := $(ORI_SW_DIR)/dpi/ori_noc_drv_dpi.c $(ORI_SW_SRCS)
# svdpi.h comes with Verilator; a missing Verilator fails the target.
ORI_SW_SVDPI_INC = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
ORI_SW_MODEL_SRCS := dv/model/ori_model.cpp dv/model/ori_model_dpi.cpp

.PHONY: sw

$(ORI_SW_OUT)/%.o: $(ORI_SW_DIR)/%.c $(ORI_SW_HDRS)
	@mkdir -p $(@D)
	$(ORI_SW_CC) $(ORI_SW_CFLAGS) -c $< -o $@

$(ORI_SW_OUT)/libori_noc_drv.a: $(ORI_SW_OBJS)
	rm -f $@
	ar rcs $@ $^

$(ORI_SW_OUT)/ori_noc_drv_dpi.o: $(ORI_SW_DIR)/dpi/ori_noc_drv_dpi.c $(ORI_SW_HDRS)
	@mkdir -p $(@D)
	@test -f $(ORI_SW_SVDPI_INC)/svdpi.h || { echo "svdpi.h not found (Verilator)"; exit 1; }
	$(ORI_SW_CC) $(ORI_SW_CFLAGS) -I$(ORI_SW_SVDPI_INC) -c $< -o $@
	$(ORI_SW_CXX) -std=c++17 -x c++ -Wall -Wextra -Werror -O2 -DVERILATOR=1 -I$(ORI_SW_DIR) \
	  -I$(ORI_SW_SVDPI_INC) -c $< -o $(ORI_SW_OUT)/ori_noc_drv_dpi_cxx.o

ORI_SW_FAKE := $(ORI_SW_DIR)/test/ori_fake_regs.c
ORI_SW_FAKE_HDR := $(ORI_SW_DIR)/test/ori_fake_regs.h

$(ORI_SW_OUT)/ori_noc_drv_selftest: $(ORI_SW_DIR)/test/ori_noc_drv_selftest.c $(ORI_SW_FAKE) \
    $(ORI_SW_FAKE_HDR) $(ORI_SW_OUT)/libori_noc_drv.a $(ORI_SW_HDRS)
	$(ORI_SW_CC) $(ORI_SW_CFLAGS) -I$(ORI_SW_DIR)/test $< $(ORI_SW_FAKE) \
	  $(ORI_SW_OUT)/libori_noc_drv.a -o $@

$(ORI_SW_OUT)/ori_noc_rel_selftest: $(ORI_SW_DIR)/test/ori_noc_rel_selftest.c $(ORI_SW_FAKE) \
    $(ORI_SW_FAKE_HDR) $(ORI_SW_OUT)/libori_noc_drv.a $(ORI_SW_HDRS)
	$(ORI_SW_CC) $(ORI_SW_CFLAGS) -I$(ORI_SW_DIR)/test $< $(ORI_SW_FAKE) \
	  $(ORI_SW_OUT)/libori_noc_drv.a -o $@

$(ORI_SW_OUT)/ori_noc_drv_model_check: $(ORI_SW_DIR)/test/ori_noc_drv_model_check.c \
    $(ORI_SW_OUT)/libori_noc_drv.a $(ORI_SW_MODEL_SRCS) $(ORI_SW_HDRS)
	$(ORI_SW_CC) $(ORI_SW_CFLAGS) -c $< -o $(ORI_SW_OUT)/ori_noc_drv_model_check.o
	$(ORI_SW_CXX) -std=c++17 -O2 -Wall -Wextra -Werror $(ORI_SW_OUT)/ori_noc_drv_model_check.o \
	  $(ORI_SW_MODEL_SRCS) $(ORI_SW_OUT)/libori_noc_drv.a -o $@

sw: $(ORI_SW_OUT)/libori_noc_drv.a $(ORI_SW_OUT)/ori_noc_drv_dpi.o \
    $(ORI_SW_OUT)/ori_noc_drv_selftest $(ORI_SW_OUT)/ori_noc_rel_selftest \
    $(ORI_SW_OUT)/ori_noc_drv_model_check
	$(ORI_SW_OUT)/ori_noc_drv_selftest
	$(ORI_SW_OUT)/ori_noc_rel_selftest
	$(ORI_SW_OUT)/ori_noc_drv_model_check
