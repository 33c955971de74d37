# mi.sdc: timing constraints of the MI synthesis wrapper (syn/mi, make synth-mi). Picoseconds.
# The NoC clock at 500 MHz; every other port has an input or output delay of 30 % of the
# period, as in the router wrapper (syn/router).
set noc_period 2000
set io_delay [expr {$noc_period * 0.3}]

create_clock -name clk_noc -period $noc_period [get_ports clk_i]

set in_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock [get_clocks clk_noc] $in_ports
set_output_delay $io_delay -clock [get_clocks clk_noc] [all_outputs]
