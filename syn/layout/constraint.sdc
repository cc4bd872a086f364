# Unit clock, 533 MHz at the slow corner
set_units -time ps
create_clock -name clk -period 1876 [get_ports clk]

# Clock uncertainty
# Hold is checked on one clock edge against the propagated tree, so period
# jitter does not enter it and a smaller margin covers the tree's variation.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets on a virtual clock
# A unit's ports face registers of its neighbours, which see the same clock
# tree, so the budgets count from the registers' clock edge rather than from
# the clock port.
create_clock -name clk_io -period 1876
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

# Unit port delays, a fifth of the period for the neighbour's logic
# The reset input is timed like the data inputs, because placement buffers
# its net before timing repair.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 375 -clock clk_io $unit_inputs
set_input_delay -min 20 -clock clk_io $unit_inputs
set_output_delay -max 375 -clock clk_io [all_outputs]
set_output_delay -min 20 -clock clk_io [all_outputs]
