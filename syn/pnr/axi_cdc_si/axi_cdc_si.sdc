# axi_cdc_si.sdc: timing constraints of the layout partition axi_cdc_si (the AXI4 clock crossing
# of an SI: the NI is the manager, the endpoint the subordinate). Picoseconds. Derived from the
# top-level constraints of the sensor hub (syn/ori_noc.sdc): the same clocks, the same crossing
# bounds, resets and test mode, and on every port an input or output delay of 30 % of the period
# of its clock, the top level's fraction. The AXI ports on either side are FIFO registers or
# registered at the NI or at the SoC (architecture, "Physical design"), so the logic side has the
# other 70 %.
set noc_period 2000
set ep_period 2500
set io_fraction 0.3

create_clock -name clk_noc -period $noc_period [get_ports noc_clk_i]
create_clock -name clk_ep -period $ep_period [get_ports ep_clk_i]

# Timing exception: the two clocks are asynchronous. -allow_paths keeps the crossing paths
# timed, so that the bounds below apply (as at the top level).
set_clock_groups -name ori_async -asynchronous -allow_paths -group clk_noc -group clk_ep

# Timing exceptions of the crossing, as at the top level: gray-coded pointers into two-flop
# synchronizers and FIFO storage read only after its write pointer has crossed, so each path
# is bounded by one period of the destination clock, data path only; hold is not checked, as
# the capturing flop is a synchronizer or samples data that have been stable for at least two
# of its cycles.
set_max_delay $noc_period -ignore_clock_latency -from [get_clocks clk_ep] \
  -to [get_clocks clk_noc]
set_max_delay $ep_period -ignore_clock_latency -from [get_clocks clk_noc] \
  -to [get_clocks clk_ep]
set_false_path -hold -from [get_clocks clk_ep] -to [get_clocks clk_noc]
set_false_path -hold -from [get_clocks clk_noc] -to [get_clocks clk_ep]

# Timing exceptions: pin resets are asynchronous and reach only reset synchronizers (false
# path from the pins); scan_mode_i is the static test-mode input, held low in functional
# operation, and the functional mode is analysed.
set_false_path -from [get_ports {ep_rst_ni noc_rst_ni}]
set_case_analysis 0 [get_ports scan_mode_i]

# Input and output delays: the subordinate side and the quiesce pins in the endpoint domain,
# the manager side and the quiesce register side in the NoC domain.
proc ori_delay {dir clk period fraction ports} {
  set d [expr {$period * $fraction}]
  if {$dir eq "in"} {
    set_input_delay $d -clock [get_clocks $clk] $ports
  } else {
    set_output_delay $d -clock [get_clocks $clk] $ports
  }
}
ori_delay in clk_ep $ep_period $io_fraction [get_ports {ep_rst_ni ep_qreq_i axi_sub_rsp_i[*]}]
ori_delay out clk_ep $ep_period $io_fraction [get_ports {ep_qack_o axi_sub_req_o[*]}]
ori_delay in clk_noc $noc_period $io_fraction \
  [get_ports {noc_rst_ni scan_mode_i noc_qreq_i noc_qack_i axi_mgr_req_i[*]}]
ori_delay out clk_noc $noc_period $io_fraction [get_ports {noc_qreq_o axi_mgr_rsp_o[*]}]
