# Oriole-NoC build targets. Each calls a standard tool; see README.
#   make lint    Verilator -Wall and slang on each shipped configuration, Verible format check
#   make test    every test of dv/tests (self-checking, fixed seeds, assertions on)
#   make elab    Yosys read_slang: no unintended latch, combinational loop, undriven or
#                multiply driven net, on each shipped configuration
#   make tables  regenerate rtl/pkg/ori_route_tbl_pkg.sv from the reference model
SHELL := bash
.SHELLFLAGS := -o pipefail -c
JOBS ?= $(shell nproc)

# Shipped configurations, by ori_cfg_pkg::cfg_by_index: 0 edge XY, 1 edge YX, 2 sensor hub.
CONFIGS := 0 1 2
DESIGN_F := rtl/ori_network.f
LINT_TOP := ori_lint_top
BUILD := build

SV_FILES := $(shell find rtl dv lint -name '*.sv' -o -name '*.svh' | sort)
TESTS ?= $(sort $(patsubst dv/tests/%/test.f,%,$(wildcard dv/tests/*/test.f)))
KNOWN_FAILING := dv/tests/known_failing.txt

.PHONY: all lint lint-verilator lint-slang lint-format test elab clean

all: lint test elab

# ---------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "verilator -Wall: configuration $$c"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(DESIGN_F) lint/$(LINT_TOP).sv \
	    --top-module $(LINT_TOP) -GCfgSel=$$c || exit 1; \
	done

lint-slang:
	@for c in $(CONFIGS); do \
	  echo "slang: configuration $$c"; \
	  slang --quiet -f $(DESIGN_F) lint/$(LINT_TOP).sv --top $(LINT_TOP) -G CfgSel=$$c \
	    || exit 1; \
	done

lint-format:
	@echo "verible-verilog-format --verify: $(words $(SV_FILES)) files"
	@bad=0; for f in $(SV_FILES); do \
	  verible-verilog-format --flagfile lint/verible_format.flags --verify $$f > /dev/null 2>&1 \
	    || { echo "not formatted: $$f"; bad=1; }; \
	done; [[ $$bad -eq 0 ]]

# ---------------------------------------------------------------------------------------------
# Tests run in parallel; the summary counts every test. A test listed in $(KNOWN_FAILING)
# (and in doc/known_issues.rst) still runs and is counted as failed, but does not fail the
# target; any other failure does.
test: model
	@rm -rf $(BUILD)/builds $(BUILD)/tests
	@mkdir -p $(BUILD)/tests
	@printf '%s\n' $(TESTS) | ORI_REUSE_BUILD=1 xargs -P $(JOBS) -I{} bash dv/run_test.sh {} \
	  | tee $(BUILD)/tests.log || true
	@pass=0; fail=0; unexpected=0; \
	for t in $(TESTS); do \
	  s=$$(cat $(BUILD)/tests/$$t/status 2>/dev/null || echo FAIL); \
	  if [[ $$s == PASS ]]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    if grep -q "^$$t\b" $(KNOWN_FAILING) 2>/dev/null; then echo "known failing: $$t"; \
	    else echo "FAILED: $$t"; unexpected=$$((unexpected+1)); fi; fi; \
	done; \
	grep -h '^RESULT' $(BUILD)/tests/*/run.log 2>/dev/null | sort > $(BUILD)/results.txt || true; \
	cat $(BUILD)/results.txt; \
	echo "$$pass passed, $$fail failed"; \
	[[ $$unexpected -eq 0 && $$((pass+fail)) -gt 0 ]]

# ---------------------------------------------------------------------------------------------
elab:
	@for c in $(CONFIGS); do \
	  echo "yosys read_slang: configuration $$c"; \
	  yosys -q -l $(BUILD)/elab_$$c.log -p "read_slang -D SYNTHESIS -f $(DESIGN_F) \
	    lint/$(LINT_TOP).sv --top $(LINT_TOP) -G CfgSel=$$c; \
	    tcl lint/elab_check.tcl" || exit 1; \
	done

# ---------------------------------------------------------------------------------------------
# Reference model: self test, route-table generator (make model, make tables).
include dv/model/model.mk

clean:
	rm -rf $(BUILD)
