# smoke.sh: settings of the netlist smoke test of the partition router_node_r5 (make pnr-smoke,
# dv/tb/netlist/run_netlist_smoke.sh). Clock name:period in ps (the partition's SDC); ports
# name[:clock[:kind]] (dv/tb/netlist/ori_smoke_gen.py), every port not listed random. strap_i:
# ori_strap_pkg::router_strap(HubCfg, 5), as ori_noc ties it (printed from the package by a
# simulation of that function). Scan inputs: functional mode. The link words, chain words,
# clock-gate enable and NI-side inputs are random bits: flits with codeword errors and credit
# violations are part of the stimulus.
# shellcheck disable=SC2034
SMOKE_CLOCKS=(clk_i:2000)
SMOKE_PORTS=(rst_ni::reset
  strap_i::const=0528410000000000000000000000000000000000000000000000000990c88000c0c0c00
  scan_mode_i::zero scan_en_i::zero)
SMOKE_CYCLES=4000
