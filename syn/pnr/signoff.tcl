# =============================================================================
# signoff.tcl : slack, routing and cell count of a routed unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures 0

# -----------------------------------------------------------------------------
# Setup and hold slack at every corner (ps)
# -----------------------------------------------------------------------------
puts [format "%-8s %-6s %10s %12s" corner check "worst ps" "tns ps"]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set tns   [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    puts [format "%-8s %-6s %10.1f %12.1f" $corner $check $worst $tns]
    if {$worst < 0.0} { incr failures }
  }
}

# -----------------------------------------------------------------------------
# Ports without a minimum and a maximum delay
# -----------------------------------------------------------------------------
# A port that no cell reads, or that only a tie cell drives, has no path to
# constrain. Such ports are counted apart. The slack of a port is read from one
# timing update, because a path search per port did not finish on units with
# many thousand ports. A port with no path of a kind keeps an infinite slack.
set block [ord::get_db_block]
set clock_names {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_names [get_full_name $source] }
}

proc port_is_idle {block name} {
  set bterm [$block findBTerm $name]
  if {$bterm eq "NULL" || [$bterm getNet] eq "NULL"} { return 1 }
  foreach iterm [[$bterm getNet] getITerms] {
    if {![string match TIE* [[[$iterm getInst] getMaster] getName]]} { return 0 }
  }
  return 1
}

proc port_is_timed {port side} {
  set slack [get_property $port slack_$side]
  return [expr {[string is double -strict $slack] && abs($slack) < 1e6}]
}

set bare 0
set idle 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_names $name] >= 0} { continue }
  foreach side {min max} {
    if {[port_is_timed $port $side]} { continue }
    if {[port_is_idle $block $name]} {
      incr idle
    } else {
      puts "port without a $side delay path: $name"
      incr bare
    }
  }
}
puts "ports without a constrained path: $bare"
puts "unread or constant port sides: $idle"
if {$bare != 0} { incr failures }

# -----------------------------------------------------------------------------
# Routing: nets with two or more pins and no wire, router violations
# -----------------------------------------------------------------------------
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr open_nets }
}
puts "nets without a route: $open_nets"
if {$open_nets != 0} { incr failures }

set route_json [file join $::env(LOG_DIR) 5_2_route.json]
set route_file [open $route_json]
set route [read $route_file]
close $route_file
if {![regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} $route -> drc]} {
  puts "router violations: no count in $route_json"
  set drc unknown
}
puts "router violations: $drc"
if {$drc ne "0"} { incr failures }

# -----------------------------------------------------------------------------
# Cells and area, physical-only cells apart
# -----------------------------------------------------------------------------
# Hold repair names its buffers hold<n>, which is how they are counted here.
set cells 0
set physical 0
set macros 0
set hold_buffers 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} || [string match ENDCAP* $type]
      || [$master isFiller]} {
    incr physical
  } elseif {[string match BLOCK* $type]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if {[regexp {^hold[0-9]+$} [$inst getName]]} { incr hold_buffers }
  }
}
puts "cells: $cells (physical-only: $physical)"
puts [format "cell area: %.1f um2" $cell_area]
puts [format "macros: %d (%.1f um2)" $macros $macro_area]
puts "hold buffers: $hold_buffers"

# -----------------------------------------------------------------------------
# Clock insertion delay, to check the tree delay of the port constraints
# -----------------------------------------------------------------------------
report_clock_latency -digits 1

if {$failures != 0} {
  puts "signoff: FAILED ($failures checks)"
  exit 1
}
puts "signoff: passed"
