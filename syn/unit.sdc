# Unit clock, 533 MHz at the slow corner
set_units -time ps
create_clock -name clk -period 1876 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets on a virtual clock
# A unit's ports face registers of its neighbours, which see the same clock
# tree, so the budgets count from the registers' clock edge rather than from
# the clock port.
create_clock -name clk_io -period 1876
set_clock_uncertainty 50 [get_clocks clk_io]

# Find the unit's ports that are ports of the block
# BLOCK_PORTS names them, or patterns of them, for each unit (set in the
# Makefile). A pattern that matches no port stops the constraints, because
# it would leave a block port at the looser budget of the units.
if {![info exists ::env(BLOCK_PORTS)] || [string trim $::env(BLOCK_PORTS)] eq ""} {
  error "BLOCK_PORTS must name the unit's ports that are ports of the block"
}
set block_ports {}
foreach pattern $::env(BLOCK_PORTS) {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "BLOCK_PORTS names $pattern, which matches no port"
  }
  set block_ports [concat $block_ports $ports]
}
set unit_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $block_ports]]
set unit_outputs [delete_from_list [all_outputs] $block_ports]
set block_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $unit_inputs]]
set block_outputs [delete_from_list [all_outputs] $unit_outputs]

# Unit port delays, a fifth of the period for the neighbour's logic
if {[llength $unit_inputs] > 0} {
  set_input_delay -max 375 -clock clk_io $unit_inputs
  set_input_delay -min 20 -clock clk_io $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max 375 -clock clk_io $unit_outputs
  set_output_delay -min 20 -clock clk_io $unit_outputs
}

# Block port delays as in syn/xt.sdc, the reset input among them
set_input_delay -max 600 -clock clk_io $block_inputs
set_input_delay -min 50 -clock clk_io $block_inputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max 600 -clock clk_io $block_outputs
  set_output_delay -min 50 -clock clk_io $block_outputs
}
