# ori_pnr_signoff.tcl: sign-off figures of one layout partition (make pnr), run by OpenROAD
# inside the flow (make run) after the flow's final step. Loads 6_final.odb with its SDC and
# both corners of the flow settings, reads the parasitics the flow extracted (6_final.spef),
# propagates the clocks and writes $ORI_REPORT, one "key value" line each:
#   cells, area_um2, core_um2, util_pct   standard cells and macros (tap, fill and other
#                                         physical-only cells left out), their area, the core
#                                         area and the utilization
#   nets, unrouted_nets                   signal nets with two or more terminals, and those of
#                                         them without routed wires
#   ports_without_delay                   lines of check_setup's listing of data ports that
#                                         have no input or output delay (0: none)
#   setup_wns_<c>, setup_tns_<c>          worst and total negative setup slack at corner c
#   hold_wns_<c>                          worst hold slack at corner c (c = WC, BC)
#   setup_wns_<c>_<clock>                 worst setup slack per clock at c
#   sdf_<c>                               1 once the routed design's delays at corner c are
#                                         written to $RESULTS_DIR/6_final_<c>.sdf (for the
#                                         netlist smoke test, make pnr-smoke)
#   end of report
# Slacks in picoseconds. A missing input or a clock without a timed path fails the script
# (exit status 1) and no report is written.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

proc ori_fail { msg } {
  puts "ori_pnr_signoff: $msg"
  exit 1
}

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } { ori_fail "no parasitics $spef" }
read_spef $spef
set_propagated_clock [all_clocks]

set out {}
proc emit { key value } {
  global out
  append out "$key $value\n"
}

# Cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set um2 [expr { double($dbu) * $dbu }]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [string match "CORE_*" $type] && $type ne "CORE" } { continue }
  if { [string match "ENDCAP*" $type] || [string match "*TAPCELL*" [$master getName]]
       || [string match "FILL*" [$master getName]] || [string match "DECAP*" [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + [$master getWidth] * [$master getHeight] / $um2 }]
}
set core [$block getCoreArea]
set core_um2 [expr { [$core dx] * [$core dy] / $um2 }]
emit cells $cells
emit area_um2 [format %.1f $area]
emit core_um2 [format %.1f $core_um2]
emit util_pct [format %.1f [expr { 100.0 * $area / $core_um2 }]]

# Routing: every signal net with two or more terminals has wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } { continue }
  set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terms < 2 } { continue }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } { puts "ori_pnr_signoff: unrouted net [$net getName]" }
  }
}
emit nets $nets
emit unrouted_nets $unrouted

# Constraints: every data port has an input or output delay. check_setup lists the ports
# without one; every non-empty line of its listing (heading or port) is counted, so that any
# finding fails the gate whatever its layout.
set chk [file join [file dirname $::env(ORI_REPORT)] ori_signoff_check_setup.txt]
check_setup -verbose -no_input_delay -no_output_delay > $chk
set undelayed 0
set fh [open $chk r]
foreach line [split [read $fh] "\n"] {
  if { [string trim $line] ne "" } {
    incr undelayed
    puts "ori_pnr_signoff: no delay: [string trim $line]"
  }
}
close $fh
emit ports_without_delay $undelayed

# Timing at both corners
foreach corner {WC BC} {
  emit setup_wns_$corner [format %.1f [sta::worst_slack -corner $corner -max]]
  emit setup_tns_$corner [format %.1f [sta::total_negative_slack -corner $corner -max]]
  emit hold_wns_$corner [format %.1f [sta::worst_slack -corner $corner -min]]
  foreach clk [all_clocks] {
    set name [get_name $clk]
    set paths [find_timing_paths -corner $corner -path_delay max -to [get_clocks $name]]
    if { [llength $paths] == 0 } { ori_fail "clock $name has no timed path at $corner" }
    emit setup_wns_${corner}_$name [format %.1f [get_property [lindex $paths 0] slack]]
  }
}

# Delays of the routed design with its extracted parasitics, per corner, for the smoke test
# of the netlist (dv/tb/netlist/run_netlist_smoke.sh reads them into an event-driven
# simulation of the cell models).
foreach corner {WC BC} {
  set sdf $::env(RESULTS_DIR)/6_final_$corner.sdf
  write_sdf -corner $corner -no_timestamp $sdf
  if { ![file exists $sdf] || [file size $sdf] == 0 } { ori_fail "no SDF written at $corner" }
  emit sdf_$corner 1
}

set f [open $::env(ORI_REPORT) w]
puts -nonewline $f $out
puts $f "end of report"
close $f
puts -nonewline $out
