# ori_noc.sdc: timing constraints of the Oriole-NoC configuration wrappers ori_noc_edge and
# ori_noc_hub (DESIGN_NAME of the flow settings). Times are in picoseconds, the time unit of
# the ASAP7 liberty files used by the OpenROAD flow.
#
# Clocks (requirements): NoC 500 MHz, each endpoint AXI clock 400 MHz, APB4 configuration
# 100 MHz. The endpoint clocks are asynchronous to each other and to the NoC clock; the
# configuration clock is asynchronous to the NoC clock.
#
# Every signal that crosses between clocks goes through the clock-crossing cells (clock-domain
# crossing document): gray-coded FIFO pointers and the APB request/acknowledge levels into
# two-flop synchronizers, FIFO storage and the APB transfer and response registers read
# through multiplexers while held stable, and pin resets into reset synchronizers. The
# constraints below bound each of these paths; no other path between the clocks exists.

# ----------------------------------------------------------------------------------------------
# Configuration: endpoint index of each MI and SI (ascending router order, ori_cfg_pkg)
# ----------------------------------------------------------------------------------------------
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "ori_noc_edge"}]
if {$design_name eq "ori_noc_hub"} {
  # MIs at routers 1, 2, 5; SIs at routers 3, 6, 7.
  set mi_ep {0 1 3}
  set si_ep {2 4 5}
} elseif {$design_name eq "ori_noc_edge"} {
  # MIs at routers 0-7; SIs at routers 8-15.
  set mi_ep {0 1 2 3 4 5 6 7}
  set si_ep {8 9 10 11 12 13 14 15}
} else {
  error "ori_noc.sdc: unknown design $design_name"
}
set num_ep [expr {[llength $mi_ep] + [llength $si_ep]}]

# ----------------------------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------------------------
set noc_period 2000
set ep_period 2500
set cfg_period 10000
# Input and output delay: 30 % of the period of the port's clock.
set io_fraction 0.3

create_clock -name clk_noc -period $noc_period [get_ports clk_noc_i]
create_clock -name clk_cfg -period $cfg_period [get_ports clk_cfg_i]
set ep_clocks {}
for {set e 0} {$e < $num_ep} {incr e} {
  create_clock -name clk_ep_$e -period $ep_period [get_ports "clk_ep_i\[$e\]"]
  lappend ep_clocks clk_ep_$e
}

# Asynchronous clock groups: the NoC clock, the configuration clock and each endpoint clock.
# -allow_paths keeps the crossing paths in the analysis, so that the set_max_delay bounds below
# apply to them: without it OpenSTA removes every path between the groups, and an unbounded
# crossing could be placed and routed with any delay. A crossing path that no bound below
# covers is then timed against the nearest edges of the two clocks and shows up as a
# violation instead of being hidden.
set group_args [list -group clk_noc -group clk_cfg]
foreach clk $ep_clocks {
  lappend group_args -group $clk
}
set_clock_groups -name ori_async -asynchronous -allow_paths {*}$group_args

# ----------------------------------------------------------------------------------------------
# Clock-domain crossings. OpenSTA has no -datapath_only; -ignore_clock_latency bounds the data
# path alone (launch clock-to-output, wires and logic, capture setup), which is its equivalent.
# Each bound is one period of the destination clock:
#  - gray-coded pointers (ori_cdc_fifo): from the pointer register to the first synchronizer
#    flop. One bit changes per source clock; a bound of one destination period keeps the skew
#    between the bits below one destination cycle, so the synchronized pointer is always a
#    value the pointer has held.
#  - data held stable by the handshake: FIFO storage read through the read multiplexer (an
#    entry is read only after its write pointer has crossed, at least two destination edges
#    after the write), and the APB transfer and response registers of ori_apb_cdc (held while
#    the request or acknowledge is up and sampled only after it has crossed). One destination
#    period is therefore enough, and keeps the data ahead of the synchronized control.
#  - APB request and acknowledge levels (ori_apb_cdc): into their synchronizers, as a pointer.
# The same bound applies to every path from one clock to another, so it is written once per
# ordered pair of clocks.
# Hold is not checked across the crossings: the capturing flop is a synchronizer or samples
# data that have been stable for at least two of its cycles.
# ----------------------------------------------------------------------------------------------
foreach clk $ep_clocks {
  # Endpoint to NoC: AW, W, AR at an MI, B, R at an SI; pointers of the other direction.
  set_max_delay $noc_period -ignore_clock_latency -from [get_clocks $clk] \
    -to [get_clocks clk_noc]
  # NoC to endpoint: the reverse.
  set_max_delay $ep_period -ignore_clock_latency -from [get_clocks clk_noc] \
    -to [get_clocks $clk]
  set_false_path -hold -from [get_clocks $clk] -to [get_clocks clk_noc]
  set_false_path -hold -from [get_clocks clk_noc] -to [get_clocks $clk]
}
# APB4 crossing: transfer and request into the NoC clock, response and acknowledge back.
set_max_delay $noc_period -ignore_clock_latency -from [get_clocks clk_cfg] \
  -to [get_clocks clk_noc]
set_max_delay $cfg_period -ignore_clock_latency -from [get_clocks clk_noc] \
  -to [get_clocks clk_cfg]
set_false_path -hold -from [get_clocks clk_cfg] -to [get_clocks clk_noc]
set_false_path -hold -from [get_clocks clk_noc] -to [get_clocks clk_cfg]

# ----------------------------------------------------------------------------------------------
# Resets and test mode
# ----------------------------------------------------------------------------------------------
# Pin resets are asynchronous: they reach only the reset synchronizers (ori_rst_sync), which
# assert at once and release on an edge of their own clock, and, through the scan-mode
# multiplexer, the reset trees in scan mode. False path from the pins; the synchronized resets
# are timed from the synchronizer flops as ordinary recovery and removal paths.
set_false_path -from [get_ports rst_noc_ni]
set_false_path -from [get_ports rst_cfg_ni]
set_false_path -from [get_ports {rst_ep_ni[*]}]
# scan_mode_i is a static test-mode signal, held low in functional operation; the functional
# mode is analysed, with every reset synchronizer driving its domain's reset tree.
set_case_analysis 0 [get_ports scan_mode_i]

# ----------------------------------------------------------------------------------------------
# Input and output delays, each relative to the clock of its port
# ----------------------------------------------------------------------------------------------
proc ori_bus_bits {name first count} {
  set bits {}
  for {set b $first} {$b < $first + $count} {incr b} {
    lappend bits [get_ports "$name\[$b\]"]
  }
  return $bits
}

proc ori_io_delay {dir clk period fraction ports} {
  set delay [expr {$period * $fraction}]
  if {$dir eq "in"} {
    set_input_delay $delay -clock [get_clocks $clk] $ports
  } else {
    set_output_delay $delay -clock [get_clocks $clk] $ports
  }
}

# NoC and configuration domains. scan_en_i (quasi-static shift enable) and the interrupts are
# in the NoC domain.
ori_io_delay in clk_noc $noc_period $io_fraction [get_ports {rst_noc_ni scan_mode_i scan_en_i}]
ori_io_delay out clk_noc $noc_period $io_fraction [get_ports {irq_error_o irq_timeout_o}]
ori_io_delay in clk_cfg $cfg_period $io_fraction [get_ports rst_cfg_ni]
ori_io_delay in clk_cfg $cfg_period $io_fraction [get_ports {apb_req_i[*]}]
ori_io_delay out clk_cfg $cfg_period $io_fraction [get_ports {apb_rsp_o[*]}]

# Endpoint resets and quiesce handshakes (endpoint clock of each)
for {set e 0} {$e < $num_ep} {incr e} {
  ori_io_delay in clk_ep_$e $ep_period $io_fraction [get_ports "rst_ep_ni\[$e\]"]
  ori_io_delay in clk_ep_$e $ep_period $io_fraction [get_ports "qreq_i\[$e\]"]
  ori_io_delay out clk_ep_$e $ep_period $io_fraction [get_ports "qack_o\[$e\]"]
}

# AXI bundles: bundle i of an array occupies bits [i * width +: width].
set req_w [expr {[llength [get_ports {mi_req_i[*]}]] / [llength $mi_ep]}]
set rsp_w [expr {[llength [get_ports {mi_rsp_o[*]}]] / [llength $mi_ep]}]
set m 0
foreach e $mi_ep {
  set req_bits [ori_bus_bits mi_req_i [expr {$m * $req_w}] $req_w]
  set rsp_bits [ori_bus_bits mi_rsp_o [expr {$m * $rsp_w}] $rsp_w]
  ori_io_delay in clk_ep_$e $ep_period $io_fraction $req_bits
  ori_io_delay out clk_ep_$e $ep_period $io_fraction $rsp_bits
  incr m
}
set s 0
foreach e $si_ep {
  set req_bits [ori_bus_bits si_req_o [expr {$s * $req_w}] $req_w]
  set rsp_bits [ori_bus_bits si_rsp_i [expr {$s * $rsp_w}] $rsp_w]
  ori_io_delay out clk_ep_$e $ep_period $io_fraction $req_bits
  ori_io_delay in clk_ep_$e $ep_period $io_fraction $rsp_bits
  incr s
}
