# Mutation testing and seed runs (dv/mutants/ori_mutants.py).
#   make mutants         apply each mutant of dv/mutants/mutants.tsv (deliberate test bugs) to a
#                        copy of rtl/ under build/mutants, behind a run-time select, and run its
#                        unit's tests; fails on a mutant that survives unproved and unwaived, a
#                        mutant that cannot be applied, or an unmutated run that fails
#   make mutants-update  the same, and writes the results into dv/mutants/mutants.tsv
#   make seeds           the random tests on 20 seeds besides the committed ones (outside CI);
#                        SEED_TESTS picks the tests
MUTANTS_PY := python3 dv/mutants/ori_mutants.py
MUTANTS_JOBS ?= $(JOBS)

# Random tests: unit, network and top level (each edge top-level build takes 15 to 20
# CPU-minutes).
SEED_TESTS ?= credit_counter_random fifo_random rr_arb_random \
  router_random_edge_r0 router_random_edge_r5 router_random_edgeyx_r6 router_random_hub_r0 \
  router_random_hub_r4 router_random_hub_r5 mi_random_edge mi_random_hub mi_lite_random_hub \
  mi_net_random_edge si_random_edge si_random_hub e2e_random_edge e2e_random_hub \
  cdc_fifo_400_500 cdc_apb_100_500 cdc_axi_mi cdc_axi_si cdc_quiesce_mi_mixed \
  cdc_quiesce_si_mixed network_traffic_edge_xy network_traffic_edge_yx network_traffic_hub \
  network_traffic_ring6 network_saturate_hub top_hub top_saturate_hub top_err_soak_hub \
  top_random_edge top_random_edge_yx top_err_soak_edge
SEED_FIRST ?= 101
SEED_COUNT ?= 20

.PHONY: mutants mutants-update seeds

mutants:
	$(MUTANTS_PY) run --jobs $(MUTANTS_JOBS)

mutants-update:
	$(MUTANTS_PY) run --jobs $(MUTANTS_JOBS) --update

seeds:
	$(MUTANTS_PY) seeds --jobs $(MUTANTS_JOBS) --first $(SEED_FIRST) --count $(SEED_COUNT) \
	  $(SEED_TESTS)
