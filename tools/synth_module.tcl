# =============================================================================
# synth_module.tcl : register-to-register timing of one synthesized module
# =============================================================================
# gatesyn tools/synth_module.tcl TOP NETLIST SDC REPORT "REGISTERS" LIB..

lassign $argv top netlist sdc report groups
foreach lib [lrange $argv 5 end] { read_liberty $lib }
read_rtl $netlist
link_design -as_written $top
read_sdc $sdc

set starts [all_registers -clock_pins]
set ends   [all_registers -data_pins]

# -----------------------------------------------------------------------------
# Every endpoint between registers, worst first
# -----------------------------------------------------------------------------
report_checks -from $starts -to $ends -path_count 1000000 -format end > $report.ends
set in [open $report.ends r]
set lines [split [read $in] "\n"]
close $in
file delete $report.ends

set endpoints {}
foreach line $lines {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
    lappend endpoints [list $pin $slack $line]
  }
}
if {[llength $endpoints] == 0} {
  puts "no path between registers in $netlist"
  exit 1
}

# -----------------------------------------------------------------------------
# Summary, the ten worst endpoints and the worst of each named register
# -----------------------------------------------------------------------------
set leaves [get_cells -hierarchical -filter "is_hierarchical==false" *]
set out [open $report w]
puts $out [format "%-14s %s" summary $top]
puts $out [format "%-14s %d" cells [llength $leaves]]
puts $out [format "%-14s %.1f" reg_ws_ps [lindex $endpoints 0 1]]
foreach entry [lrange $endpoints 0 9] { puts $out [lindex $entry 2] }
foreach name $groups {
  puts $out "registers $name"
  set found 0
  set length [string length $name]
  foreach entry $endpoints {
    set pin [lindex $entry 0]
    if {[string range $pin 0 [expr {$length - 1}]] eq $name
        && [string index $pin $length] in {\[ $}} {
      puts $out [lindex $entry 2]
      set found 1
      break
    }
  }
  if {!$found} { puts $out "no endpoint" }
}
close $out

report_checks -from $starts -to $ends >> $report
