# Chilwa-SPS timing constraints

set clock_period 15.625
set input_delay_max 4.0
set input_delay_min 0.4
set output_delay_max 4.0
set output_delay_min -0.1

# Define the block clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# Constrain every input, reset included, as synchronous data
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Model the surrounding logic
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
