# cfg.sdc: timing constraints of the layout partition cfg (the register unit ori_noc_cfg: APB4
# crossing, register block and the configuration domain's reset synchronizer). Picoseconds.
# Derived from the top-level constraints of the sensor hub (syn/ori_noc.sdc): the same clocks, the
# same bounds on the APB4 crossing, and on every port an input or output delay of 30 % of the
# period of its clock, the top level's fraction. The ports toward the fabric are registered on at
# least one side of the boundary (architecture, "Physical design"), so the registered side needs
# only its clock-to-output delay and the wire out of its 30 %, and the logic side has the other 70
# %.
set noc_period 2000
set cfg_period 10000
set io_fraction 0.3

create_clock -name clk_noc -period $noc_period [get_ports clk_noc_i]
create_clock -name clk_cfg -period $cfg_period [get_ports clk_cfg_i]

# Timing exception: the two clocks are asynchronous. -allow_paths keeps the crossing paths
# timed, so that the bounds below apply (as at the top level).
set_clock_groups -name ori_async -asynchronous -allow_paths -group clk_noc -group clk_cfg

# Timing exceptions of the APB4 crossing, as at the top level: the transfer and response
# registers are held stable by the request/acknowledge handshake and the levels go into
# two-flop synchronizers, so each path is bounded by one period of the destination clock, data
# path only; hold is not checked, as the capturing flop is a synchronizer or samples data that
# have been stable for at least two of its cycles.
set_max_delay $noc_period -ignore_clock_latency -from [get_clocks clk_cfg] \
  -to [get_clocks clk_noc]
set_max_delay $cfg_period -ignore_clock_latency -from [get_clocks clk_noc] \
  -to [get_clocks clk_cfg]
set_false_path -hold -from [get_clocks clk_cfg] -to [get_clocks clk_noc]
set_false_path -hold -from [get_clocks clk_noc] -to [get_clocks clk_cfg]

# Timing exceptions: rst_cfg_ni is the pin reset, asynchronous, and reaches only the reset
# synchronizer of the configuration domain (false path from the pin); scan_mode_i is the
# static test-mode input, held low in functional operation, and the functional mode is
# analysed, as at the top level.
set_false_path -from [get_ports rst_cfg_ni]
set_case_analysis 0 [get_ports scan_mode_i]

# Input and output delays: APB4 and its reset in the configuration domain, the rest in the
# NoC domain.
set cfg_in [get_ports {rst_cfg_ni apb_req_i[*]}]
set cfg_out [get_ports {apb_rsp_o[*]}]
set_input_delay [expr {$cfg_period * $io_fraction}] -clock [get_clocks clk_cfg] $cfg_in
set_output_delay [expr {$cfg_period * $io_fraction}] -clock [get_clocks clk_cfg] $cfg_out
set noc_in {}
foreach p [all_inputs] {
  set n [get_full_name $p]
  if {$n ni {clk_noc_i clk_cfg_i rst_cfg_ni} && ![string match apb_req_i* $n]} {
    lappend noc_in $p
  }
}
set noc_out {}
foreach p [all_outputs] {
  if {![string match apb_rsp_o* [get_full_name $p]]} {
    lappend noc_out $p
  }
}
set_input_delay [expr {$noc_period * $io_fraction}] -clock [get_clocks clk_noc] $noc_in
set_output_delay [expr {$noc_period * $io_fraction}] -clock [get_clocks clk_noc] $noc_out
