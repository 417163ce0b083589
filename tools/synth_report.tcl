# =============================================================================
# synth_report.tcl : area and worst paths of a synthesized netlist
# =============================================================================
# gatesyn tools/synth_report.tcl TOP NETLIST SDC REPORT LIB..

# A unit left out of a netlist of unit groups is a module with its ports
# alone, whose outputs nothing drives.
lassign $argv top netlist sdc report
foreach lib [lrange $argv 4 end] { read_liberty $lib }
read_rtl $netlist
link_design -as_written $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Summary: cells, area, flops, macros and the worst setup slack
# -----------------------------------------------------------------------------
set leaves [get_cells -hierarchical -filter "is_hierarchical==false" *]
set area   0.0
foreach cell $leaves { set area [expr {$area + [get_property $cell area]}] }

set macro_count [dict create]
set macro_area  [dict create]
foreach cell [get_cells -hierarchical -filter "is_macro==true" *] {
  set ref [get_property $cell ref_name]
  if {![dict exists $macro_area $ref]} { dict set macro_area $ref 0.0 }
  dict incr macro_count $ref
  dict set macro_area $ref [expr {[dict get $macro_area $ref] + [get_property $cell area]}]
}

set flops 0
foreach cell [all_registers -cells -edge_triggered] {
  if {![get_property $cell is_macro]} { incr flops }
}

set out [open $report w]
puts $out [format "%-14s %s" summary $top]
puts $out [format "%-14s %d" cells [llength $leaves]]
puts $out [format "%-14s %.1f" area_um2 $area]
puts $out [format "%-14s %d" flops $flops]
dict for {ref count} $macro_count {
  puts $out [format "%-14s %s %d %.1f" macro $ref $count [dict get $macro_area $ref]]
}
puts $out [format "%-14s %.1f" setup_ws_ps [worst_slack -max]]
close $out

# -----------------------------------------------------------------------------
# Area, worst slack, the ten worst endpoints and the worst path in full
# -----------------------------------------------------------------------------
report_design_area                        >> $report
report_cell_usage                        >> $report
report_wns -max                          >> $report
report_checks -path_count 10 -format end >> $report
report_checks -path_count 10             >> $report

# -----------------------------------------------------------------------------
# The same without the reset ports, whose tree layout builds: the ten worst
# endpoints of paths from registers and from the other inputs
# -----------------------------------------------------------------------------
set resets [get_ports -quiet {i_rst_n i_presetn rst_n}]
set starts [all_registers -clock_pins]
set inputs [all_inputs -no_clocks]
if {[llength $resets] != 0} { set inputs [delete_from_list $inputs $resets] }
set out [open $report a]
puts $out "paths_without_resets"
close $out
report_checks -from $starts -path_count 10 -format end >> $report
report_checks -from $starts                              >> $report
if {[llength $inputs] != 0} {
  report_checks -from $inputs -path_count 10 -format end >> $report
  report_checks -from $inputs                            >> $report
}

# -----------------------------------------------------------------------------
# Paths between the units of a joined netlist
# -----------------------------------------------------------------------------
# SYNTH_INSTANCES names the unit instances of the top, and top for the
# top's own registers. The worst path into each from the registers and
# macros of the others is listed, and the worst of their slacks closes the
# report.
if {[info exists ::env(SYNTH_INSTANCES)] && [llength $::env(SYNTH_INSTANCES)] > 1} {
  set instances $::env(SYNTH_INSTANCES)
  foreach instance $instances { set members($instance) {} }
  set with_top [info exists members(top)]
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    set instance [lindex [split $name .] 0]
    if {[info exists members($instance)]} {
      lappend members($instance) $cell
    } elseif {$with_top && [string first . $name] < 0} {
      lappend members(top) $cell
    }
  }

  set out [open $report a]
  puts $out "paths_between_units"
  close $out
  foreach instance $instances {
    set others {}
    foreach other $instances {
      if {$other ne $instance} { lappend others {*}$members($other) }
    }
    set out [open $report a]
    puts $out "into $instance"
    close $out
    if {[llength $others] == 0 || [llength $members($instance)] == 0} { continue }
    report_checks -from $others -to $members($instance) >> $report
  }

  set worst {}
  set in_section 0
  set text [open $report]
  foreach line [split [read $text] \n] {
    if {$line eq "paths_between_units"} { set in_section 1 }
    if {$in_section && [regexp {^\s*(-?[0-9.]+)\s+slack} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
  }
  close $text
  set out [open $report a]
  puts $out [format "%-14s %s" between_ws_ps [expr {$worst eq "" ? "none" : [format %.1f $worst]}]]
  close $out
}
