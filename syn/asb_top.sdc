# =============================================================================
# asb_top.sdc : timing constraints of the full block, ASAP7 units (ps)
# =============================================================================

set core_period 2500
set apb_period  10000

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name apb_clk  -period $apb_period  [get_ports i_pclk]

# the two domains meet only through the synchronizer wrappers
set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}

# port budgets
set core_in  [get_ports {i_rst_n i_rx_* i_tx_*}]
set core_out [get_ports {o_rx_* o_tx_* o_irq}]
set apb_in   [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_presetn}]
set apb_out  [get_ports {o_prdata* o_pready o_pslverr}]

set_input_delay  -clock core_clk -max [expr {0.30 * $core_period}] $core_in
set_input_delay  -clock core_clk -min [expr {0.02 * $core_period}] $core_in
set_output_delay -clock core_clk -max [expr {0.30 * $core_period}] $core_out
set_output_delay -clock core_clk -min [expr {0.02 * $core_period}] $core_out
set_input_delay  -clock apb_clk  -max [expr {0.30 * $apb_period}]  $apb_in
set_input_delay  -clock apb_clk  -min [expr {0.02 * $apb_period}]  $apb_in
set_output_delay -clock apb_clk  -max [expr {0.30 * $apb_period}]  $apb_out
set_output_delay -clock apb_clk  -min [expr {0.02 * $apb_period}]  $apb_out

set_load 2.0 [all_outputs]
