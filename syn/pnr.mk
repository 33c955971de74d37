# syn/pnr.mk: make pnr, the layout gate on the sensor hub, included by the Makefile. Runs
# outside CI (hours; start it in the background, one partition at a time).
#   make pnr                          every partition, the netlist smoke test, the table, the top
#   make pnr PNR_PARTS=router_node    one partition (then the smoke test and the table)
#   make pnr-table                    the table of the partitions already laid out
# Per partition p (syn/pnr/<p>/config.mk and <p>.sdc, shared settings in syn/pnr/block.mk) the
# stock OpenROAD flow ($(FLOW_HOME)) takes the partition from RTL through floorplan,
# placement, clock-tree synthesis and routing to its final database in build/pnr (the layout
# of the top level's BLOCKS mechanism); syn/ori_pnr_signoff.tcl then times the routed
# partition with its extracted parasitics at WC and BC and writes
# build/pnr/reports/asap7/ori_noc_hub_<p>/base/ori_signoff.txt. syn/ori_pnr_table.py reads
# those and the flow's logs and reports into one table and fails on any unrouted net, router
# DRC violation, negative setup slack at WC or BC, negative hold slack at WC or BC, or missing
# report section. pnr-smoke simulates the routed netlist of router_node (dv/tb/netlist).
# pnr-top lays out ori_noc_hub from the partitions (syn/pnr/config.mk); it fails until the RTL
# holds every partition as a module of its own (doc: integration guide, "Layout").
PNR_PARTS ?= router_node axi_cdc_mi cfg
PNR_DIR := $(BUILD)/pnr
# Threads of the OpenROAD steps.
PNR_CORES ?= 3
PNR_RESULTS = $(PNR_DIR)/results/asap7/ori_noc_hub_$(1)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/ori_noc_hub_$(1)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/ori_noc_hub_$(1)/base
# The time line of the flow's own step logs, for the sign-off step.
PNR_TIME_FORMAT = Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.
ORI_PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/$*/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
  NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-tools pnr-table pnr-smoke pnr-top $(addprefix pnr-part-,$(PNR_PARTS))

# One layout at a time: the partitions, smoke test, table and top run in this order.
.NOTPARALLEL: pnr
pnr: $(addprefix pnr-part-,$(PNR_PARTS)) pnr-smoke pnr-table pnr-top

pnr-tools:
	@[[ -n "$(FLOW_HOME)" && -f "$(FLOW_HOME)/Makefile" ]] \
	  || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@for t in yosys openroad python3 verilator; do \
	  command -v $$t > /dev/null || { echo "pnr: missing tool $$t"; exit 1; }; done

$(addprefix pnr-part-,$(PNR_PARTS)): pnr-part-%: pnr-tools
	@mkdir -p $(PNR_DIR)
	@rm -f $(call PNR_REPORTS,$*)/ori_signoff.txt
	@echo "pnr $*: flow to the routed layout (log: $(PNR_DIR)/$*.flow.log)"
	@$(ORI_PNR_FLOW) finish > $(PNR_DIR)/$*.flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*.flow.log; echo "pnr $*: flow failed"; exit 1; }
	@echo "pnr $*: sign-off timing at WC and BC"
	@ORI_REPORT=$(abspath $(call PNR_REPORTS,$*))/ori_signoff.txt \
	  /usr/bin/time -f "$(PNR_TIME_FORMAT)" -o $(call PNR_LOGS,$*)/ori_signoff_time.log \
	  env $(ORI_PNR_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/ori_pnr_signoff.tcl) RUN_LOG_NAME_STEM=ori_signoff \
	  > $(PNR_DIR)/$*.signoff.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*.signoff.log; echo "pnr $*: sign-off failed"; exit 1; }
	@grep -q '^end of report' $(call PNR_REPORTS,$*)/ori_signoff.txt \
	  || { echo "pnr $*: sign-off report incomplete"; exit 1; }

pnr-table:
	@python3 syn/ori_pnr_table.py $(PNR_DIR) $(PNR_PARTS)

# Smoke test of the routed netlist of router_node with the platform's cell models.
pnr-smoke: pnr-tools
	@bash dv/tb/netlist/run_netlist_smoke.sh $(PNR_DIR) \
	  $(call PNR_RESULTS,router_node)/6_final.v

pnr-top: pnr-tools
	@echo "pnr top: ori_noc_hub is not laid out: the RTL has no module per partition"
	@echo "pnr top: (router with status node, register unit) and the AXI4 MIs exceed the"
	@echo "pnr top: partition limit of 40,000 cells (integration guide, \"Layout\")"
	@exit 1
