# smoke.sh: settings of the netlist smoke test of the partition ni_mi (make pnr-smoke,
# dv/tb/netlist/run_netlist_smoke.sh). Clock name:period in ps (the partition's SDC); ports
# name[:clock[:kind]] (dv/tb/netlist/ori_smoke_gen.py), every port not listed random. node_i:
# router 1, as ori_noc ties it. Scan inputs: functional mode. The AXI, link, node and control
# inputs are random bits.
# shellcheck disable=SC2034
SMOKE_CLOCKS=(clk_i:2000)
SMOKE_PORTS=(rst_ni::reset node_i::const=1 scan_mode_i::zero scan_en_i::zero)
SMOKE_CYCLES=4000
