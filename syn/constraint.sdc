# One clock at 320 MHz, ASAP7 units in picoseconds

set clk_period 3125
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_n has its delays like every other input, but it only reaches the asynchronous inputs of the
# reset synchronizer, whose output is timed.
set_false_path -from [get_ports rst_n]
