# syn/synth.mk: make synth, included by the Makefile. Runs outside CI (about an hour for both
# configurations; start it in the background).
#   make synth                 both configurations (SYNTH_DESIGNS = edge hub)
#   make synth SYNTH_DESIGNS=edge
#   make synth SYNTH_STAGE=1_synth   time the synthesized netlist, without the floorplan
# Per configuration the stock OpenROAD flow ($(FLOW_HOME)) with syn/config_<d>.mk takes the
# design through synthesis and floorplan in build/synth/<d>; syn/ori_synth_report.tcl then
# loads the floorplan with its SDC, times it at the WC and BC corners and writes
# build/synth/<d>/synth_report.txt (cells and area per unit and per unit instance, macros,
# worst slack per clock, the ten worst paths), and syn/ori_synth_units.py writes
# build/synth/<d>/synth_units.txt from the coarse netlist of the synthesis step (flop,
# memory, multiplexer, compare and adder bits per unit instance and its largest sub-blocks).
# The target fails when the flow fails or a report section is missing.
SYNTH_DESIGNS ?= edge hub
# The flow stage that is timed: 2_floorplan (the default) or 1_synth (synthesis only).
SYNTH_STAGE ?= 2_floorplan
SYNTH_FLOW_TARGET := $(if $(filter 1_synth,$(SYNTH_STAGE)),synth,floorplan)
SYNTH_DIR := $(BUILD)/synth
# Threads of the OpenROAD steps.
SYNTH_CORES ?= 4
ORI_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config_$*.mk) WORK_HOME=$(abspath $(SYNTH_DIR)/$*) \
  NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-tools synth-router synth-mi

synth: $(addprefix synth-,$(SYNTH_DESIGNS))

synth-tools:
	@[[ -n "$(FLOW_HOME)" && -f "$(FLOW_HOME)/Makefile" ]] \
	  || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@for t in yosys openroad python3; do \
	  command -v $$t > /dev/null || { echo "synth: missing tool $$t"; exit 1; }; done

synth-%: synth-tools
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/synth_report.txt
	@echo "synth $*: flow to $(SYNTH_FLOW_TARGET) (log: $(SYNTH_DIR)/$*/flow.log)"
	@TMPDIR=/tmp $(ORI_FLOW) $(SYNTH_FLOW_TARGET) > $(SYNTH_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/flow.log; echo "synth $*: flow failed"; exit 1; }
	@echo "synth $*: timing at WC and BC, report"
	@ORI_STAGE=$(SYNTH_STAGE) ORI_REPORT=$(abspath $(SYNTH_DIR)/$*/synth_report.txt) $(ORI_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/ori_synth_report.tcl) RUN_LOG_NAME_STEM=ori_synth_report \
	  > $(SYNTH_DIR)/$*/report.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/report.log; echo "synth $*: report failed"; exit 1; }
	@grep -q '^end of report' $(SYNTH_DIR)/$*/synth_report.txt \
	  || { echo "synth $*: report incomplete"; exit 1; }
	@python3 syn/ori_synth_units.py \
	  $(SYNTH_DIR)/$*/results/asap7/ori_noc_$*/base/mem.json ori_noc_$* \
	  $(SYNTH_DIR)/$*/synth_units.txt > /dev/null \
	  || { echo "synth $*: unit contributors failed"; exit 1; }
	@grep -q '^end of unit contributors' $(SYNTH_DIR)/$*/synth_units.txt \
	  || { echo "synth $*: unit contributors incomplete"; exit 1; }
	@cat $(SYNTH_DIR)/$*/synth_report.txt

# make synth-paths-<d> (after make synth of d, same SYNTH_STAGE): syn/ori_synth_paths.tcl on
# the timed stage writes build/synth/<d>/synth_paths.txt, the worst setup paths at WC through
# the link receivers and senders, into the router inputs' VC buffers and into the clock-gate
# cells' enables. Fails when the script fails or a group has no timed path.
synth-paths-%: synth-tools
	@ORI_STAGE=$(SYNTH_STAGE) ORI_REPORT=$(abspath $(SYNTH_DIR)/$*/synth_paths.txt) $(ORI_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/ori_synth_paths.tcl) RUN_LOG_NAME_STEM=ori_synth_paths \
	  > $(SYNTH_DIR)/$*/paths.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/paths.log; echo "synth-paths $*: failed"; exit 1; }
	@grep -q '^end of report' $(SYNTH_DIR)/$*/synth_paths.txt \
	  || { echo "synth-paths $*: report incomplete"; exit 1; }
	@cat $(SYNTH_DIR)/$*/synth_paths.txt

# make synth-router: the cell count of one edge-compute router with the link layer with retry
# off and on (syn/router: ori_router at router 5 in a wrapper, the stock flow's synthesis, flat),
# a few minutes each. Prints the cell count and area of each from the flow's synthesis
# statistics (build/synth/router_lr<0|1>); the target fails when the flow fails or the figures
# are missing.
SYNTH_ROUTER_SETTINGS ?= 0 1
synth-router: synth-tools
	@for r in $(SYNTH_ROUTER_SETTINGS); do \
	  d=$(abspath $(SYNTH_DIR))/router_lr$$r; mkdir -p $$d; \
	  echo "synth-router: link_retry $$r (log: $$d/flow.log)"; \
	  TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/router/config.mk) ORI_LINK_RETRY=$$r WORK_HOME=$$d \
	    NUM_CORES=$(SYNTH_CORES) synth > $$d/flow.log 2>&1 \
	    || { tail -20 $$d/flow.log; echo "synth-router: flow failed"; exit 1; }; \
	  f=$$(find $$d/reports -name synth_stat.txt | head -1); \
	  [[ -n "$$f" ]] || { echo "synth-router: no synthesis statistics"; exit 1; }; \
	  c=$$(grep -m1 -iE '^ *[0-9]+ +[0-9.E+]+ +cells$$|number of cells' $$f | awk '{print $$1 " cells"}'); \
	  a=$$(grep -m1 -i 'chip area' $$f); \
	  [[ -n "$$c" && -n "$$a" ]] || { echo "synth-router: cells or area missing in $$f"; exit 1; }; \
	  echo "router 5, link_retry $$r: $$c; $$a"; \
	done

# make synth-mi: the cells per submodule of one sensor-hub MI with its NI flit port, the cut
# of an NI layout partition (syn/mi: ori_ni_mi and ori_ni_flit_port of the hub at router
# SYNTH_MI_NODE in a wrapper: 1 (the default) or 2 for an AXI4 MI, 5 with SYNTH_MI_LITE=1 for
# the AXI4-Lite MI; the stock flow's synthesis, hierarchical as in make synth), a few
# minutes. Prints the cells and area of every kept module, per unit and in all, and the
# word-level flop, multiplexer and compare bits per sub-block (syn/ori_synth_units.py;
# build/synth/mi_r<node>/mi_cells.txt and mi_units.txt). The target fails when the flow
# fails or a figure is missing.
SYNTH_MI_NODE ?= 1
SYNTH_MI_LITE ?= 0
synth-mi: synth-tools
	@d=$(abspath $(SYNTH_DIR))/mi_r$(SYNTH_MI_NODE); mkdir -p $$d; \
	  echo "synth-mi: router $(SYNTH_MI_NODE) (log: $$d/flow.log)"; \
	  TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/mi/config.mk) ORI_MI_NODE=$(SYNTH_MI_NODE) \
	    ORI_MI_LITE=$(SYNTH_MI_LITE) WORK_HOME=$$d \
	    NUM_CORES=$(SYNTH_CORES) synth > $$d/flow.log 2>&1 \
	    || { tail -20 $$d/flow.log; echo "synth-mi: flow failed"; exit 1; }; \
	  s=$$d/reports/asap7/ori_syn_mi_r$(SYNTH_MI_NODE)/base/synth_stat.txt; \
	  j=$$d/results/asap7/ori_syn_mi_r$(SYNTH_MI_NODE)/base/mem.json; \
	  python3 syn/ori_synth_units.py --cells $$s ori_syn_mi $$d/mi_cells.txt \
	    || { echo "synth-mi: cells per module failed"; exit 1; }; \
	  python3 syn/ori_synth_units.py $$j ori_syn_mi $$d/mi_units.txt \
	    || { echo "synth-mi: unit contributors failed"; exit 1; }; \
	  grep -q '^end of cells per module' $$d/mi_cells.txt \
	    && grep -q '^end of unit contributors' $$d/mi_units.txt \
	    || { echo "synth-mi: report incomplete"; exit 1; }
