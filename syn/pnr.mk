# syn/pnr.mk: make pnr, the layout gate on the sensor hub, included by the Makefile. Runs
# outside CI (hours; start it in the background, one layout at a time).
#   make pnr                          every partition, the netlist smoke test, the table, the top
#   make pnr PNR_PARTS=cfg            one partition (then the smoke test and the table)
#   make pnr-part-<p>                 one partition's layout and sign-off
#   make pnr-part-<p> PNR_TARGET=5_1_grt   one partition through global routing only
#   make pnr-table                    the table of the partitions already laid out
#   make pnr-smoke                    the netlist smoke test of every routed partition
#   make pnr-smoke-plant              the smoke test's own check (a deliberate test bug)
# Per partition p (syn/pnr/<p>/config.mk and <p>.sdc, shared settings in syn/pnr/block.mk)
# syn/ori_pnr_part.sh runs the stock OpenROAD flow ($(FLOW_HOME)) from RTL through floorplan,
# placement, clock-tree synthesis and routing to the final database, in a cache entry keyed by
# the partition's sources, settings and the flow's version ($(ORI_PNR_CACHE)/<p>-<key>, outside
# the work tree; build/pnr/<p> links to it): an unchanged partition is not laid out again and
# one that stopped resumes at its last completed step. syn/ori_pnr_signoff.tcl then times the
# routed partition with its extracted parasitics at WC and BC, writes ori_signoff.txt in the
# entry's report folder and the routed design's delays (6_final_<corner>.sdf) for the smoke
# test. syn/ori_pnr_table.py reads the reports and the flow's step logs into one table (per
# step: time, CPU and peak memory) and fails on any unrouted net, router DRC violation,
# negative setup slack at WC or BC, negative hold slack at WC or BC, or missing report section.
# pnr-smoke (dv/tb/netlist/run_netlist_smoke.sh) simulates each routed partition against its
# RTL with the routed delays. pnr-top lays out ori_noc_hub from the partitions.
# Every partition with settings in syn/pnr; the gate lays out PNR_PARTS.
PNR_ALL := $(patsubst syn/pnr/%/config.mk,%,$(wildcard syn/pnr/*/config.mk))
PNR_PARTS ?= $(PNR_ALL)
PNR_DIR := $(BUILD)/pnr
# Result cache, outside the work tree.
ORI_PNR_CACHE ?= /var/tmp/ori_pnr_cache
# Threads of the OpenROAD steps.
PNR_CORES ?= 2
# Flow target of pnr-part-<p>: finish (routed, then signed off) or 5_1_grt (global routing).
PNR_TARGET ?= finish
# Corners of the smoke test's delays.
PNR_SMOKE_CORNERS ?= WC BC

.PHONY: pnr pnr-tools pnr-table pnr-smoke pnr-smoke-plant pnr-top \
  $(addprefix pnr-part-,$(PNR_ALL)) $(addprefix pnr-smoke-,$(PNR_ALL))

# One layout at a time: the partitions, smoke test, table and top run in this order.
.NOTPARALLEL: pnr
pnr: $(addprefix pnr-part-,$(PNR_PARTS)) pnr-smoke pnr-table pnr-top

pnr-tools:
	@[[ -n "$(FLOW_HOME)" && -f "$(FLOW_HOME)/Makefile" ]] \
	  || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@for t in yosys openroad python3 verilator iverilog vvp flock sha256sum; do \
	  command -v $$t > /dev/null || { echo "pnr: missing tool $$t"; exit 1; }; done

$(addprefix pnr-part-,$(PNR_ALL)): pnr-part-%: pnr-tools
	@bash syn/ori_pnr_part.sh run $* $(ORI_PNR_CACHE) $(PNR_CORES) $(PNR_TARGET) $(PNR_DIR)/$*

pnr-table:
	@python3 syn/ori_pnr_table.py $(foreach p,$(PNR_PARTS),$(p)=$(PNR_DIR)/$(p))

# Smoke test of each routed partition: the entry of its present sources must be routed and
# signed off (a stale link under build/pnr is not used).
.NOTPARALLEL: pnr-smoke
pnr-smoke: $(addprefix pnr-smoke-,$(PNR_PARTS))

$(addprefix pnr-smoke-,$(PNR_ALL)): pnr-smoke-%: pnr-tools
	@e=$$(bash syn/ori_pnr_part.sh entry $* $(ORI_PNR_CACHE)) || exit 1; \
	  bash dv/tb/netlist/run_netlist_smoke.sh $* $$e/results/asap7/ori_noc_hub_$*/base \
	  $(PNR_DIR)/smoke/$* $(PNR_SMOKE_CORNERS)

# The smoke test's own check: the routed netlist of PNR_PLANT_PART with one deliberate test
# bug (dv/tb/netlist/ori_smoke_plant.py, on a copy under build/) must fail the smoke test.
PNR_PLANT_PART ?= cfg
pnr-smoke-plant: pnr-tools
	@e=$$(bash syn/ori_pnr_part.sh entry $(PNR_PLANT_PART) $(ORI_PNR_CACHE)) || exit 1; \
	  r=$$e/results/asap7/ori_noc_hub_$(PNR_PLANT_PART)/base; \
	  o=$(PNR_DIR)/smoke_plant/$(PNR_PLANT_PART); mkdir -p $$o; \
	  python3 dv/tb/netlist/ori_smoke_plant.py $$r/6_final.v $$o/6_final_planted.v \
	    $$r/6_final_WC.sdf $$o/6_final_WC.sdf \
	    || { echo "pnr-smoke-plant: FAIL: no deliberate test bug applied"; exit 1; }; \
	  if ORI_SMOKE_NETLIST=$$o/6_final_planted.v ORI_SMOKE_SDF_DIR=$$o \
	    bash dv/tb/netlist/run_netlist_smoke.sh \
	    $(PNR_PLANT_PART) $$r $$o WC > $$o/smoke.log 2>&1; then \
	    cat $$o/smoke.log; echo "pnr-smoke-plant: FAIL: the deliberate test bug was not caught"; \
	    exit 1; fi; \
	  if ! grep -q '^compare: .* [1-9][0-9]* differences' $$o/smoke.log; then \
	    cat $$o/smoke.log; echo "pnr-smoke-plant: FAIL: the smoke test failed without a difference"; \
	    exit 1; fi; \
	  grep '^compare' $$o/smoke.log | head -5; \
	  echo "pnr-smoke-plant: PASS (the deliberate test bug was caught; $$o/smoke.log)"

# The BLOCKS top is not built yet: the flow names each partition's macro after its top
# module, and the hub's instances are ori_noc_router_node, ori_noc_ni, ori_axi_cdc and
# ori_noc_cfg with their shape parameters, where the partitions' top modules are the hub
# bindings of syn/pnr (one module name for every router shape). The top's synthesis would
# have to map each instance to the partition of its shape (integration guide, "Layout").
pnr-top: pnr-tools
	@echo "pnr top: ori_noc_hub is not laid out: the flow cannot map the hub's partition"
	@echo "pnr top: instances (ori_noc_router_node and the other partition modules with their"
	@echo "pnr top: shape parameters) to the partitions' macros (integration guide, \"Layout\")"
	@exit 1
