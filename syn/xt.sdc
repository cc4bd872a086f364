# Core clock, 533 MHz
create_clock -name clk -period 1876 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays, separate minimum and maximum
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 600 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
