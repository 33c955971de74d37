# Oriole-NoC build targets. Each calls a standard tool; see README.
#   make lint    Verilator -Wall and slang on each shipped configuration, Verible format check
#   make test    every test of dv/tests (self-checking, fixed seeds, assertions on)
#   make coverage the tests of make test built with line coverage and the covergroups, then
#                the report per unit (dv/coverage); make coverage-report: the report alone
#   make elab    Yosys read_slang: no unintended latch, combinational loop, undriven or
#                multiply driven net, on each shipped configuration
#   make tables  regenerate rtl/pkg/ori_route_tbl_pkg.sv from the reference model
#   make formal  SymbiYosys proofs of the small control blocks
#   make sw      build the C driver and run its host tests
#   make regs    regenerate the register block and sw/ori_regs.h from rtl/regs/ori_regs.rdl
#   make synth   synthesis, floorplan and timing on ASAP7 of both configurations (syn/synth.mk)
SHELL := bash
.SHELLFLAGS := -o pipefail -c
JOBS ?= $(shell nproc)

# Shipped configurations, by ori_cfg_pkg::cfg_by_index: 0 edge XY, 1 edge YX, 2 sensor hub,
# 3 edge-compute torus.
CONFIGS := 0 1 2 3
DESIGN_F := rtl/ori_noc.f
LINT_TOP := ori_lint_top
BUILD := build

SV_FILES := $(shell find rtl dv lint -name '*.sv' -o -name '*.svh' | sort)
TESTS ?= $(sort $(patsubst dv/tests/%/test.f,%,$(wildcard dv/tests/*/test.f)))
KNOWN_FAILING := dv/tests/known_failing.txt

.PHONY: all lint lint-verilator lint-slang lint-slang-macro lint-format test coverage \
  coverage-report elab elab-tools clean

all: lint test elab

# ---------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format regs-check

# One target per configuration, so that make -j runs them side by side.
lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))
lint-verilator-%:
	@echo "verilator -Wall: configuration $*"
	@verilator --lint-only -Wall lint/verilator.vlt -f $(DESIGN_F) lint/$(LINT_TOP).sv \
	  --top-module $(LINT_TOP) -GCfgSel=$*

# slang also elaborates the edge fabric with the memory macro models (ORI_MACRO_MODELS), so
# that the macro side of the RAM wrappers is checked in place.
lint-slang: $(addprefix lint-slang-,$(CONFIGS)) lint-slang-macro
lint-slang-macro:
	@echo "slang: configuration 0 on the memory macro models"
	@slang --quiet -f $(DESIGN_F) -f dv/tech/macro_models.f lint/$(LINT_TOP).sv \
	  --top $(LINT_TOP) -G CfgSel=0
lint-slang-%:
	@echo "slang: configuration $*"
	@slang --quiet -f $(DESIGN_F) lint/$(LINT_TOP).sv --top $(LINT_TOP) -G CfgSel=$*

lint-format:
	@echo "verible-verilog-format --verify: $(words $(FORMAT_FILES)) files"
	@printf '%s\n' $(FORMAT_FILES) | xargs -P $(JOBS) -I{} bash -c \
	  'verible-verilog-format --flagfile lint/verible_format.flags --verify {} > /dev/null 2>&1 \
	    || { echo "not formatted: {}"; exit 1; }'

# ---------------------------------------------------------------------------------------------
# Tests run in parallel; the summary counts every test. A test listed in $(KNOWN_FAILING)
# (and in doc/known_issues.rst) still runs and is counted as failed, but does not fail the
# target; any other failure does. Each test prints its CPU seconds: the build's at the test
# that built it (0 at the tests that share it), and its run's; the summary adds them up.
# Build sharing: tests whose test.f is the same share one simulator (dv/run_test.sh); a new
# test that differs from an existing one only in stimulus or checks copies its test.f and
# selects its behaviour by plusargs, and so costs no build. A test folder keeps this form
# (test.f, optional plusargs, seed and prepare); a new folder needs no conversion. The build
# is keyed by test.f, the coverage switch and the C++ compiler (ORI_CXX, Clang by default;
# dv/run_test.sh).
# The torus's saturation target is relative to the mesh's: when network_perf_torus runs, the
# ratio of its saturation RESULT line to network_perf_edge's is checked and added to the
# results (dv/tb/network/ori_net_perf_ratio.sh); a missing line fails the target, and so does
# a missed ratio unless torus_saturation_ratio stands in $(KNOWN_FAILING) (a missed target of
# the known-issues list).
# Order: the first test of each simulator goes ahead, heaviest build first (whole fabric,
# then the edge network, then the rest; sensor-hub builds a step lighter), and the tests that
# reuse a simulator follow all of them, so that no job slot waits on a build that another
# slot is doing.
# With COVERAGE=1 (set by make coverage) every build has line coverage and the covergroups
# and every run writes build/tests/NAME/coverage.dat; make coverage-report reads those.
COVERAGE ?= $(if $(filter coverage,$(MAKECMDGOALS)),1,0)
test: model sw
	@rm -rf $(BUILD)/builds $(BUILD)/tests
	@mkdir -p $(BUILD)/tests
	@for t in $(TESTS); do f=dv/tests/$$t/test.f; k=$$(md5sum < $$f | cut -c1-16); w=1; \
	  if grep -q -e 'rtl/ori_noc.f' -e 'rtl/top/' $$f; then w=4; \
	  elif grep -q 'rtl/network/network.f' $$f; then w=3; fi; \
	  if [[ $$w -gt 1 ]] && grep -q -e 'CfgSel=[23]' -e 'CfgIdx=[23]' -e 'Hub=1' $$f; then \
	    w=$$((w-1)); fi; \
	  echo "$$w $$k $$t"; done | sort -s -k1,1nr \
	  | awk '!seen[$$2]++ { print $$3; next } { rest = rest $$3 "\n" } END { printf "%s", rest }' \
	  > $(BUILD)/test_order.txt
	@ORI_COVERAGE=$(COVERAGE) ORI_REUSE_BUILD=1 xargs -P $(JOBS) -I{} bash dv/run_test.sh {} \
	  < $(BUILD)/test_order.txt | tee $(BUILD)/tests.log || true
	@pass=0; fail=0; unexpected=0; builds=0; bcpu=0; rcpu=0; \
	for t in $(TESTS); do \
	  s=$$(cat $(BUILD)/tests/$$t/status 2>/dev/null || echo FAIL); \
	  if [[ $$s == PASS ]]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    if grep -q "^$$t\b" $(KNOWN_FAILING) 2>/dev/null; then echo "known failing: $$t"; \
	    else echo "FAILED: $$t"; unexpected=$$((unexpected+1)); fi; fi; \
	done; \
	read -r builds bcpu rcpu < <(cat $(patsubst %,$(BUILD)/tests/%/cpu,$(TESTS)) 2>/dev/null \
	  | awk '$$1 > 0 { n++ } { b += $$1; r += $$2 } END { printf "%d %.0f %.0f", n, b, r }'); \
	grep -h '^RESULT' $(BUILD)/tests/*/run.log 2>/dev/null | sort > $(BUILD)/results.txt || true; \
	if [[ " $(TESTS) " == *" network_perf_torus "* ]]; then \
	  bash dv/tb/network/ori_net_perf_ratio.sh $(BUILD) >> $(BUILD)/results.txt; r=$$?; \
	  if [[ $$r -eq 2 ]] && grep -q '^torus_saturation_ratio\b' $(KNOWN_FAILING); then \
	    echo "known missed target: torus_saturation_ratio"; \
	  elif [[ $$r -ne 0 ]]; then \
	    echo "FAILED: torus saturation ratio (dv/tb/network/ori_net_perf_ratio.sh)"; \
	    tail -1 $(BUILD)/results.txt; unexpected=$$((unexpected+1)); fi; fi; \
	cat $(BUILD)/results.txt; \
	echo "CPU: $$builds builds $$bcpu s, runs $$rcpu s, together $$((bcpu+rcpu)) s"; \
	echo "$$pass passed, $$fail failed"; \
	[[ $$unexpected -eq 0 && $$((pass+fail)) -gt 0 ]]

# Coverage of the RTL from the runs of make test (dv/coverage/ori_cov_report.py): lines and
# branches per unit and in total, the exclusions of dv/coverage/exclusions, the test plan's
# cover points; fails below 90 % in total or in a unit not listed in
# dv/coverage/known_below.txt, and on a test whose coverage data is missing.
coverage: test
	@$(MAKE) --no-print-directory coverage-report
coverage-report:
	@command -v verilator_coverage > /dev/null || { echo "coverage: missing verilator_coverage"; exit 1; }
	@python3 dv/coverage/ori_cov_report.py --build $(BUILD) --tests "$(TESTS)"

# ---------------------------------------------------------------------------------------------
# The memory macros that the RAM wrappers instantiate under SYNTHESIS are read from their
# liberty files as black boxes; a missing file fails the target.
include syn/macros.mk
elab: $(addprefix elab-,$(CONFIGS))
elab-tools:
	@[[ -n "$(FLOW_HOME)" ]] || { echo "elab: FLOW_HOME is not set (macro liberty files)"; exit 1; }
	@for f in $(ORI_MACRO_LIBS) $(ORI_CELL_LIBS); do [[ -f $$f ]] || { echo "elab: missing $$f"; exit 1; }; done
	@mkdir -p $(BUILD)
elab-%: elab-tools
	@echo "yosys read_slang: configuration $*"
	@yosys -q -l $(BUILD)/elab_$*.log -p "$(foreach l,$(ORI_MACRO_LIBS) $(ORI_CELL_LIBS),read_liberty -lib $(l);) \
	  read_slang -D SYNTHESIS -f $(DESIGN_F) lint/$(LINT_TOP).sv --top $(LINT_TOP) -G CfgSel=$*; \
	  tcl lint/elab_check.tcl"

# ---------------------------------------------------------------------------------------------
# Reference model: self test, route-table generator (make model, make tables).
include dv/model/model.mk

# Register block and C header generated by PeakRDL (make regs, make regs-check).
include rtl/regs/regs.mk
# Formal proofs of the arbiter, credit counter, FIFO and CDC FIFO pointers (make formal).
include dv/formal/formal.mk

# The C driver: library and its host tests (make sw).
include sw/sw.mk

# Synthesis and timing of both configurations on ASAP7 (make synth; outside CI).
include syn/synth.mk
# Layout gate on the sensor hub (make pnr; outside CI).
include syn/pnr.mk

# Mutation testing and seed runs (make mutants, make seeds).
include dv/mutants/mutants.mk

# Generated files are exempt from the format check.
FORMAT_FILES = $(filter-out $(REGS_GEN_SV),$(SV_FILES))

clean:
	rm -rf $(BUILD)
