# ori_synth_paths.tcl: worst setup paths of named groups of the synthesized fabric (make
# synth-paths), run by OpenROAD inside the flow (make run) after make synth. Loads the stage
# that make synth timed ($ORI_STAGE: 2_floorplan or 1_synth) with its SDC and both corners,
# and writes $ORI_REPORT: per group, the number of timed paths found and the worst
# $ORI_PATHS (default 5) setup paths at WC, each with its slack, start and end point and the
# instances it passes, then "end of report". Groups (instance-name patterns of the flattened
# netlist; "*" matches across hierarchy levels):
#   link_receiver    through a cell of a router input's or NI ejection's link receiver
#   link_sender      through a cell of a link sender
#   stage1_vc_buf    ending at a router input's VC buffer (stage 1: buffer write), every path
#   gate_enable      ending at the enable pin of an integrated clock-gate cell
# A group without a timed path is reported as such and fails the script (exit status 1,
# after the report is written), as does a missing input.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr { [info exists ::env(ORI_STAGE)] ? $::env(ORI_STAGE) : "2_floorplan" }]
if { $stage ni {2_floorplan 1_synth} } { puts "ori_synth_paths: unknown stage $stage"; exit 1 }
load_design $stage.odb $stage.sdc
set count [expr { [info exists ::env(ORI_PATHS)] ? $::env(ORI_PATHS) : 5 }]
# Data pins only, as in make synth: before placement the reset trees are unbuffered.
set sta_recovery_removal_checks_enabled 0

set out {}
proc emit { line } {
  global out
  append out $line "\n"
}

# Pins of the cells whose names match a pattern
proc group_pins { pattern } {
  set cells [get_cells -quiet -hierarchical $pattern]
  if { [llength $cells] == 0 } { return {} }
  return [get_pins -quiet -of_objects $cells]
}

proc path_line { path } {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "slack %.1f from %s to %s" $slack $start $end]
}

proc path_cells { path } {
  set names {}
  foreach point [get_property $path points] {
    set pin [get_full_name [get_property $point pin]]
    set slash [string last / $pin]
    if { $slash < 0 } { continue }
    set inst [string range $pin 0 [expr { $slash - 1 }]]
    if { [lindex $names end] ne $inst } { lappend names $inst }
  }
  return $names
}

set failed 0
set groups {
  link_receiver  through {*u_link_receiver*}
  link_sender    through {*u_link_sender*}
  stage1_vc_buf  to      {*u_vc_buf*}
  gate_enable    to      icg
}
foreach { name kind pattern } $groups {
  if { $pattern eq "icg" } {
    set pins {}
    foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*" *] {
      lappend pins {*}[get_pins -quiet -of_objects $cell -filter "direction == input"]
    }
    set pins [lsearch -all -inline -glob [lmap p $pins { get_full_name $p }] */ENA]
    set pins [get_pins -quiet $pins]
  } elseif { $kind eq "to" } {
    set pins {}
    foreach pin [group_pins $pattern] {
      if { [get_property $pin direction] eq "input" } { lappend pins $pin }
    }
  } else {
    set pins [group_pins $pattern]
  }
  if { [llength $pins] == 0 } {
    emit "group $name: no cell matches $pattern"
    set failed 1
    continue
  }
  if { $kind eq "through" } {
    set paths [find_timing_paths -corner WC -path_delay max -through $pins \
      -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  } else {
    set paths [find_timing_paths -corner WC -path_delay max -to $pins \
      -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  }
  set paths [lrange $paths 0 [expr { $count - 1 }]]
  emit "group $name: [llength $pins] pins, [llength $paths] worst paths"
  if { [llength $paths] == 0 } {
    emit "group $name: no timed path"
    set failed 1
    continue
  }
  foreach path $paths {
    emit "  [path_line $path]"
    emit "    through [join [path_cells $path] { }]"
  }
}

set f [open $::env(ORI_REPORT) w]
puts -nonewline $f $out
puts $f "end of report"
close $f
puts -nonewline $out
if { $failed } { exit 1 }
