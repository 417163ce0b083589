# =============================================================================
# asb_unit.sdc : timing constraints of one unit (ps)
# =============================================================================

set core_period 2500
set apb_period  10000
set port_share  0.30
set port_min    50

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name core_clk -period $core_period [get_ports i_clk]

set apb_in  [get_ports -quiet {i_presetn i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set apb_out [get_ports -quiet {o_prdata* o_pready o_pslverr}]

# The register unit crosses to the APB clock through its synchronizers only.
if {[llength [get_ports -quiet i_pclk]] != 0} {
  create_clock -name apb_clk -period $apb_period [get_ports i_pclk]
  set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The flops that drive a unit's inputs and take its outputs hang on the same
# clock tree as its own flops, so every port delay counts from the clock at
# one of its own registers (-reference_pin), which carries the insertion
# delay of the tree at each corner once the tree is built. Measured from the
# ideal clock instead, every input path shows a hold violation of the whole
# tree delay and draws hold buffers.
proc port_delays {clock period inputs outputs} {
  global port_share port_min
  set reference [lindex [all_registers -clock $clock -clock_pins] 0]
  set options [list -clock $clock -reference_pin $reference]
  set_input_delay  {*}$options -max [expr {$port_share * $period}] $inputs
  set_input_delay  {*}$options -min $port_min                       $inputs
  set_output_delay {*}$options -max [expr {$port_share * $period}] $outputs
  set_output_delay {*}$options -min $port_min                       $outputs
}

set core_in  [all_inputs -no_clocks]
set core_out [all_outputs]
if {[llength $apb_in] != 0} {
  set core_in  [delete_from_list $core_in  $apb_in]
  set core_out [delete_from_list $core_out $apb_out]
  port_delays apb_clk $apb_period $apb_in $apb_out
}
port_delays core_clk $core_period $core_in $core_out

set_load 2.0 [all_outputs]
