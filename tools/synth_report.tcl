# =============================================================================
# synth_report.tcl : area and worst paths of a synthesized netlist
# =============================================================================
# gatesyn tools/synth_report.tcl TOP NETLIST SDC REPORT LIB..

lassign $argv top netlist sdc report
foreach lib [lrange $argv 4 end] { read_liberty $lib }
read_rtl $netlist
link_design -as_written $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Area, worst slack, the ten worst endpoints and the worst path in full
# -----------------------------------------------------------------------------
report_design_area                        > $report
report_cell_usage                        >> $report
report_wns -max                          >> $report
report_checks -path_count 10 -format end >> $report
report_checks -path_count 10             >> $report
