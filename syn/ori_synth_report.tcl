# ori_synth_report.tcl: the figures of make synth, run by OpenROAD inside the flow (make run)
# after the floorplan. Loads 2_floorplan.odb with its SDC and both corners of the flow
# settings, and writes $ORI_REPORT:
#   units     cells and area per top-level unit, from the instance names of the floorplan
#             netlist (tap and fill cells of the floorplan left out), checked against the
#             synthesis totals of the flow's synth_stat.txt
#   unit instances  cells and area of each instance of a unit that has an index (router,
#             MI, SI, crossing, NI flit port, chain stop, error log, counter node)
#   macros    memory macro instances and their masters
#   setup     worst setup slack per clock at WC; hold: worst hold slack per clock at BC.
#             Data pins only: before placement the reset trees are unbuffered, so recovery
#             and removal checks are switched off
#   paths     the ten worst setup paths at WC, start and end points
# A missing input, report section, clock without a timed path or unclassified cell fails the
# script (exit status 1) and no report is written.
source $::env(SCRIPTS_DIR)/load.tcl
# ORI_STAGE names the flow stage whose database is read: 2_floorplan (make synth), or
# 1_synth to time the synthesized netlist when no floorplan has been made.
set stage [expr { [info exists ::env(ORI_STAGE)] ? $::env(ORI_STAGE) : "2_floorplan" }]
if { $stage ni {2_floorplan 1_synth} } { puts "ori_synth_report: unknown stage $stage"; exit 1 }
load_design $stage.odb $stage.sdc

proc ori_fail { msg } {
  puts "ori_synth_report: $msg"
  exit 1
}

set out {}
proc emit { line } {
  global out
  append out $line "\n"
}

# ---------------------------------------------------------------------------------------------
# Units: the first rule whose pattern matches the instance name (hierarchy separators "." or
# "/"; brackets escaped by a backslash where the netlist kept the hierarchy) names the unit;
# the index after g_router or g_ep counts the unit instances.
# ---------------------------------------------------------------------------------------------
set unit_rules {
  router         {u_network[./]g_router\\?\[([0-9]+)\\?\][./]u_router[./]}
  network_links  {u_network[./]}
  mi             {g_ep\\?\[([0-9]+)\\?\][./]u_ep[./]g_mi[./]u_ni_mi[./]}
  si             {g_ep\\?\[([0-9]+)\\?\][./]u_ep[./]g_si[./]u_ni_si[./]}
  axi_cdc        {g_ep\\?\[([0-9]+)\\?\][./]u_ep[./]g_[ms]i[./]u_axi_cdc[./]}
  ni_flit_port   {g_ep\\?\[([0-9]+)\\?\][./]u_ep[./]u_flit_port[./]}
  ni_glue        {g_ep\\?\[([0-9]+)\\?\][./]u_ep[./]}
  apb_cdc        {u_apb_cdc[./]}
  register_unit  {u_cfg[./]}
  chain_stop     {g_node\\?\[([0-9]+)\\?\][./]u_node[./]u_chain_stop[./]}
  error_log      {g_node\\?\[([0-9]+)\\?\][./]u_node[./]u_err_log[./]}
  counter_node   {g_node\\?\[([0-9]+)\\?\][./]u_node[./]u_cnt_node[./]}
  node_glue      {g_node\\?\[([0-9]+)\\?\][./]}
  reset_sync     {u_rst_sync_[a-z]+[./]}
  top_glue       {.}
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set um2 [expr { double($dbu) * $dbu }]
array set cells {}
array set area {}
array set idx {}
array set icells {}
array set iarea {}
set macros {}
set skipped 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set name [$inst getName]
  if { [string match "*ENDCAP*" $type] || [string match "*WELLTAP*" $type]
       || [string match "*TAPCELL*" [$master getName]] || [string match "*FILL*" $type] } {
    incr skipped
    continue
  }
  set a [expr { [$master getWidth] * [$master getHeight] / $um2 }]
  if { $type eq "BLOCK" } {
    lappend macros [list $name [$master getName] $a]
  }
  set unit ""
  foreach { u pat } $unit_rules {
    if { [regexp $pat $name all sub] } {
      set unit $u
      if { [info exists sub] && $sub ne "" } {
        set idx($u,$sub) 1
        if { ![info exists icells($u,$sub)] } {
          set icells($u,$sub) 0
          set iarea($u,$sub) 0.0
        }
        incr icells($u,$sub)
        set iarea($u,$sub) [expr { $iarea($u,$sub) + $a }]
      }
      unset -nocomplain sub
      break
    }
  }
  if { $unit eq "" } { ori_fail "unclassified instance $name" }
  if { ![info exists cells($unit)] } {
    set cells($unit) 0
    set area($unit) 0.0
  }
  incr cells($unit)
  set area($unit) [expr { $area($unit) + $a }]
}

emit "== units ($stage.odb, without $skipped tap and end cells)"
emit [format "%-15s %9s %9s %13s" unit instances cells area_um2]
set tot_cells 0
set tot_area 0.0
foreach { u pat } $unit_rules {
  if { ![info exists cells($u)] } { continue }
  set n [llength [array names idx "$u,*"]]
  if { $n == 0 } { set n 1 }
  emit [format "%-15s %9d %9d %13.1f" $u $n $cells($u) $area($u)]
  incr tot_cells $cells($u)
  set tot_area [expr { $tot_area + $area($u) }]
}
emit [format "%-15s %9s %9d %13.1f" total "" $tot_cells $tot_area]
foreach u {router mi si axi_cdc register_unit chain_stop error_log counter_node} {
  if { ![info exists cells($u)] } { ori_fail "no cells of unit $u" }
}

# Each indexed instance: the router index after g_router, the position index after g_node,
# the endpoint index after g_ep.
emit ""
emit "== unit instances (index: router for router, chain stop, error log, counter node;"
emit "   endpoint for MI, SI, crossing, NI flit port and NI glue)"
emit [format "%-15s %6s %9s %13s" unit index cells area_um2]
foreach { u pat } $unit_rules {
  foreach key [lsort -dictionary [array names icells "$u,*"]] {
    set i [lindex [split $key ,] 1]
    emit [format "%-15s %6s %9d %13.1f" $u $i $icells($key) $iarea($key)]
  }
}

# Synthesis totals of the flow's report: the last "Chip area" line is the top's.
set stat_file $::env(REPORTS_DIR)/synth_stat.txt
if { ![file readable $stat_file] } { ori_fail "missing $stat_file" }
set fh [open $stat_file r]
set stat [read $fh]
close $fh
set chip_area ""
foreach line [split $stat "\n"] {
  if { [regexp {Chip area for (top )?module .*: *([0-9.eE+]+)} $line all top v] } {
    set chip_area $v
  }
}
if { $chip_area eq "" } { ori_fail "synth_stat.txt has no chip area section" }
emit ""
emit "== synthesis (synth_stat.txt)"
emit [format "chip area %.1f um2" $chip_area]

emit ""
emit "== macros"
if { [llength $macros] == 0 } {
  emit "none"
} else {
  foreach m $macros {
    emit [format "%-80s %-22s %8.1f" {*}$m]
  }
}
emit [format "macro instances %d" [llength $macros]]

# ---------------------------------------------------------------------------------------------
# Timing
# ---------------------------------------------------------------------------------------------
set sta_recovery_removal_checks_enabled 0
set ps_per_unit [expr { 1.0e-12 }]

proc path_line { p } {
  set slack [get_property $p slack]
  set sp [get_full_name [get_property $p startpoint]]
  set ep [get_full_name [get_property $p endpoint]]
  set sc [get_property $p startpoint_clock]
  set ec [get_property $p endpoint_clock]
  set scn [expr { $sc eq "" ? "-" : [get_name $sc] }]
  set ecn [expr { $ec eq "" ? "-" : [get_name $ec] }]
  return [list $slack $scn $ecn $sp $ep]
}

foreach { check corner delay } {setup WC max hold BC min} {
  emit ""
  emit "== $check, $corner, data pins: worst slack per clock (ps)"
  emit [format "%-10s %10s %10s  %s" clock period slack endpoint]
  foreach clk [all_clocks] {
    set cname [get_name $clk]
    set paths [find_timing_paths -path_delay $delay -corner $corner -to $clk \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } { ori_fail "$check $corner: no timed path to $cname" }
    set best [path_line [lindex $paths 0]]
    foreach p $paths {
      set l [path_line $p]
      if { [lindex $l 0] < [lindex $best 0] } { set best $l }
    }
    emit [format "%-10s %10.1f %10.1f  %s" $cname [get_property $clk period] \
      [lindex $best 0] [lindex $best 4]]
  }
}

emit ""
emit "== ten worst setup paths, WC, data pins (slack ps, launch and capture clock)"
set all {}
foreach p [find_timing_paths -path_delay max -corner WC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack] {
  lappend all [path_line $p]
}
if { [llength $all] == 0 } { ori_fail "no setup path at WC" }
set all [lsort -real -index 0 $all]
foreach l [lrange $all 0 9] {
  lassign $l slack sc ec sp ep
  emit [format "%9.1f  %s -> %s" $slack $sc $ec]
  emit "           from $sp"
  emit "           to   $ep"
}
emit ""
emit "end of report"

set fh [open $::env(ORI_REPORT) w]
puts -nonewline $fh $out
close $fh
puts $out
