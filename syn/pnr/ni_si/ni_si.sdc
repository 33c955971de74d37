# ni_si.sdc: timing constraints of the layout partition ni_si (an NI with its flit port and clock
# gate). Picoseconds. Derived from the top-level constraints of the sensor hub (syn/ori_noc.sdc):
# the NoC clock at 500 MHz, and on every port an input or output delay of 30 % of the period, the
# top level's fraction. Every signal that leaves the partition is registered on at least one side
# of the boundary (architecture, "Physical design": the flit port's link and credit registers
# toward the router, the crossing's FIFOs on the AXI side, the status node's entry registers); the
# registered side needs only its clock-to-output delay and the wire out of its 30 %, so the logic
# side has the other 70 %.
set noc_period 2000
set io_fraction 0.3
set io_delay [expr {$noc_period * $io_fraction}]

create_clock -name clk_noc -period $noc_period [get_ports clk_i]

set in_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock [get_clocks clk_noc] $in_ports
set_output_delay $io_delay -clock [get_clocks clk_noc] [all_outputs]

# Timing exception: scan_mode_i is the static test-mode input, held low in functional
# operation; the functional mode is analysed, as at the top level.
set_case_analysis 0 [get_ports scan_mode_i]

# Timing exception: node_i, the NI's router index, is a quasi-static strap, tied to a
# constant at the top and never changing while the clock runs (integration guide,
# "Partitions and straps"), so no path starts at it.
set_false_path -from [get_ports {node_i[*]}]
