# =============================================================================
# asb_unit.sdc : timing constraints of one unit, ASAP7 units (ps)
# =============================================================================

set core_period 2500

create_clock -name core_clk -period $core_period [get_ports i_clk]

set unit_in  [all_inputs -no_clocks]
set_input_delay  -clock core_clk -max [expr {0.30 * $core_period}] $unit_in
set_input_delay  -clock core_clk -min [expr {0.02 * $core_period}] $unit_in
set_output_delay -clock core_clk -max [expr {0.30 * $core_period}] [all_outputs]
set_output_delay -clock core_clk -min [expr {0.02 * $core_period}] [all_outputs]

set_load 2.0 [all_outputs]
