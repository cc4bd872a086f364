# Core clock, 533 MHz at the slow corner
set_units -time ps
create_clock -name clk -period 1876 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets on a virtual clock
# The ports face registers of the system around the block, on the same clock
# tree, so the budgets count from the registers' clock edge rather than from
# the clock port.
create_clock -name clk_io -period 1876
set_clock_uncertainty 50 [get_clocks clk_io]

# Port delays, a third of the period for the system's logic and wires
# The reset input is timed like the data inputs. Its port has no driving
# cell, so it drives its fan-out with no delay before layout, and the
# synthesis estimate counts a buffer tree on it.
set block_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 600 -clock clk_io $block_inputs
set_input_delay -min 50 -clock clk_io $block_inputs
set_output_delay -max 600 -clock clk_io [all_outputs]
set_output_delay -min 50 -clock clk_io [all_outputs]
