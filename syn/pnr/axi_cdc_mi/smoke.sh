# smoke.sh: settings of the netlist smoke test of the partition axi_cdc_mi (make pnr-smoke,
# dv/tb/netlist/run_netlist_smoke.sh). Clocks name:period in ps (the partition's SDC), the fastest
# first; ports name[:clock[:kind]] (dv/tb/netlist/ori_smoke_gen.py), every port not listed random
# on the first clock. The endpoint clock's side: its reset, the quiesce pins and the manager side
# (the endpoint); scan_mode_i: functional mode. The AXI valid and ready bits are random like every
# other input bit.
# shellcheck disable=SC2034
SMOKE_CLOCKS=(noc_clk_i:2000 ep_clk_i:2500)
SMOKE_PORTS=(noc_rst_ni:noc_clk_i:reset ep_rst_ni:ep_clk_i:reset ep_qreq_i:ep_clk_i
  ep_qack_o:ep_clk_i axi_mgr_req_i:ep_clk_i axi_mgr_rsp_o:ep_clk_i scan_mode_i::zero)
SMOKE_CYCLES=4000
