# =============================================================================
# asb_pas_top.sdc : timing constraints of Assabet-PAS (ps)
# =============================================================================

set core_period 2500
set apb_period  1250
set port_share  0.30
set port_min    50

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name apb_clk  -period $apb_period  [get_ports i_pclk]

# -----------------------------------------------------------------------------
# Register crossing
# -----------------------------------------------------------------------------
# The APB clock has no phase relation to the core clock. Only the first flop
# of each synchronizer wrapper samples the other clock, so the paths into the
# wrappers are left untimed.
set sync_core [get_cells -quiet -hierarchical {*u_crossing.u_sync.stage_r*}]
set sync_apb  [get_cells -quiet -hierarchical {*u_crossing.u_apb.u_sync.stage_r*}]
if {[llength $sync_core] != 0} {
  set_false_path -from [get_clocks apb_clk]  -to $sync_core
  set_false_path -from [get_clocks core_clk] -to $sync_apb
}

# The request payload and the answer word cross without synchronizers. Each
# is held from one move of the request toggle or the acknowledge to the next,
# and the far side reads it once that move has passed a synchronizer, two of
# its own cycles or more later. The paths are held to one period of the
# capturing clock without clock latency, and have no hold check because the
# clocks have no phase relation.
set payload [get_cells -quiet -hierarchical {*u_crossing.u_apb.o_tag* *u_crossing.u_apb.o_write*
                                             *u_crossing.u_apb.o_addr* *u_crossing.u_apb.o_wdata*
                                             *u_crossing.u_apb.o_strb*}]
set answer  [get_cells -quiet -hierarchical {*u_crossing.resp_*}]
if {[llength $payload] != 0} {
  set_max_delay -ignore_clock_latency $core_period -from $payload -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $apb_period  -from $answer  -to [get_clocks apb_clk]
  set_false_path -hold -from $payload -to [get_clocks core_clk]
  set_false_path -hold -from $answer  -to [get_clocks apb_clk]
}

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
  [get_ports {i_rst_n i_tx_client_* i_tx_line_tready i_rx_line_* i_rx_client_tready}] \
  [get_ports {o_tx_client_tready o_tx_line_* o_rx_line_tready o_rx_client_* o_irq}]
port_delays apb_clk $apb_period \
  [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_presetn}] \
  [get_ports {o_prdata* o_pready o_pslverr}]

set_load 2.0 [all_outputs]
