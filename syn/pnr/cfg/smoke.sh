# smoke.sh: settings of the netlist smoke test of the partition cfg (make pnr-smoke,
# dv/tb/netlist/run_netlist_smoke.sh). Clocks name:period in ps (the partition's SDC), the fastest
# first; ports name[:clock[:kind]] (dv/tb/netlist/ori_smoke_gen.py), every port not listed random
# on the first clock. apb_req_i: psel, penable, pwrite, paddr[6:0] (the global registers),
# paddr[17] (the node window), pwdata, pstrb and pprot random; the other address bits 0. Random
# APB4 inputs complete a transfer in about one configuration cycle of eight. scan_mode_i:
# functional mode.
# shellcheck disable=SC2034
SMOKE_CLOCKS=(clk_noc_i:2000 clk_cfg_i:10000)
SMOKE_PORTS=(rst_noc_ni:clk_noc_i:reset rst_cfg_ni:clk_cfg_i:reset
  apb_req_i:clk_cfg_i:mask=38001003fffffffffff
  apb_rsp_o:clk_cfg_i scan_mode_i::zero)
SMOKE_CYCLES=4000
