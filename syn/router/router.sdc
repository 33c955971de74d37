# router.sdc: timing constraints of the router synthesis wrapper (syn/router, make
# synth-router). Picoseconds. The NoC clock at 500 MHz; every other port has an input or output
# delay of 30 % of the period, the fraction of the layout partitions (syn/pnr).
set noc_period 2000
set io_delay [expr {$noc_period * 0.3}]

create_clock -name clk_noc -period $noc_period [get_ports clk_i]

set in_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock [get_clocks clk_noc] $in_ports
set_output_delay $io_delay -clock [get_clocks clk_noc] [all_outputs]

# Timing exception: scan_mode_i is the static test-mode input, held low in functional
# operation; the functional mode is analysed, as at the top level.
set_case_analysis 0 [get_ports scan_mode_i]
