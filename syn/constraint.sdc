# 360 MHz, one clock; ASAP7 time unit is the picosecond
set clk_name clk_i
set clk_period 2778
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks $clk_name]

# The reset is asynchronous and its release is synchronised outside the block
set_false_path -from [get_ports rst_ni]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock $clk_name $data_inputs
set_input_delay -min $input_min -clock $clk_name $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]
