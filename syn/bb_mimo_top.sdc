# Butterbur-MIMO timing constraints of the top, ASAP7, times in ps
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

# rst_n is asserted in step with clk, so it has the delays of every other input
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $input_min -clock clk_io $inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# drive and load of a typical neighbour, as the platform sets them for synthesis
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Assertion of rst_n clears the reset synchronizer at once, and through it
# every TREADY, PREADY, m_axis_llr_tvalid and irq falls within the cycle, so
# timing follows the clear and preset arcs.
set sta_preset_clear_arcs_enabled 1

# The release of rst_n may come at any time, and the synchronizer takes it
# in one cycle after the edge it follows, so the recovery and removal of its
# two flops are not timed. A rising rst_n reaches no other check, because
# the clear arcs carry the assertion only.
set_false_path -rise_from [get_ports rst_n] -to [all_registers -async_pins]

# Paths from rst_n through a clear arc into a register's or memory's data pin
# are false. That register is cleared by the same reset, holds no defined
# value until it is written after reset, or takes new data at every edge in
# reset (prdata_q, pslverr_q, the K-best phase flops). Its last capture in
# reset comes at the release edge, more than a cycle after the assertion has
# settled, so what it takes in at the assertion is lost.
set_false_path -from [get_ports rst_n] -through [all_registers -output_pins] -to [all_registers -data_pins]
