# Butterbur-MIMO timing constraints, ASAP7, times in ps
set clock_period 2083
set input_max    600
set input_min    50
set output_max   600
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# rst_n is released through the reset synchronizer
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n has delays like every other port, but its paths are false because
# the reset synchronizer releases it one cycle after the edge it follows
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
