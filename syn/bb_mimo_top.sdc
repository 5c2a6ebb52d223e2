# Butterbur-MIMO timing constraints, ASAP7, times in ps
set clock_period 2083
set input_max    600
set input_min    50
set output_max   600
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from a virtual clock of the same period. In the top every
# port of a unit faces registers on the same tree, so layout gives this clock
# the latency of the tree at the registers. Without it, a path from an input
# to a register would see the full insertion delay as a hold violation.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# rst_n is released through the reset synchronizer
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# rst_n has delays like every other port, but its paths are false because
# the reset synchronizer releases it one cycle after the edge it follows
set_input_delay -max $input_max -clock clk_io [get_ports rst_n]
set_input_delay -min $input_min -clock clk_io [get_ports rst_n]
set_false_path -from [get_ports rst_n]
