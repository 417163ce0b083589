# =============================================================================
# asb_top.sdc : timing constraints of the full block (ps)
# =============================================================================

set core_period 2500
set apb_period  10000
set port_share  0.30
set port_min    50

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name apb_clk  -period $apb_period  [get_ports i_pclk]

# The two domains meet only through the synchronizer wrappers.
set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The flops that drive the block's inputs and take its outputs hang on the same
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

port_delays core_clk $core_period \
  [get_ports {i_rst_n i_rx_* i_tx_*}] \
  [get_ports {o_rx_* o_tx_* o_irq}]
port_delays apb_clk $apb_period \
  [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_presetn}] \
  [get_ports {o_prdata* o_pready o_pslverr}]

set_load 2.0 [all_outputs]
