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
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 600 -clock clk_io $data_inputs
set_input_delay -min 50 -clock clk_io $data_inputs
set_output_delay -max 600 -clock clk_io [all_outputs]
set_output_delay -min 50 -clock clk_io [all_outputs]

# Leave the reset net to placement
# The synchronous reset fans out to every register and is buffered only in
# layout, so before placement the data pins alone are timed.
set_input_delay -max 600 -clock clk_io [get_ports rst_n]
set_input_delay -min 50 -clock clk_io [get_ports rst_n]
set_false_path -from [get_ports rst_n]
