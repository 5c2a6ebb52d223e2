# Butterbur-MIMO timing constraints of a unit built alone, ASAP7, times in ps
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

# A unit's rst_n is the synchronized reset, which leaves a register of the
# top on clk, so it has the delays of every other input. Its release is timed
# by recovery and removal at the registers it clears.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $input_min -clock clk_io $inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# drive and load of a typical neighbour, as the platform sets them for synthesis
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Reset assertion clears registers at once, and the outputs they drive fall
# within the cycle, so timing follows the clear and preset arcs. The layout
# steps do not keep this setting, and pnr/timing_setup.tcl sets it again.
set sta_preset_clear_arcs_enabled 1

# Paths from rst_n through a clear arc into a register's or memory's data pin
# are false. That register is cleared by the same reset, holds no defined
# value until it is written after reset, or takes new data at every edge in
# reset (prdata_q, pslverr_q, the K-best phase flops). Its last capture in
# reset comes at the release edge, more than a cycle after the assertion has
# settled, so what it takes in at the assertion is lost.
#
# For the same reason, paths from rst_n through a clear arc to an output that
# is not one of the block's ports are false. Each output of the block is
# formed from registers and memories of the unit that drives it and from that
# unit's own rst_n (an input slice's in_ready, pready), so inside the top any
# other output of a unit ends at registers' data pins or memory pins, as
# above. The outputs that carry a block port's name face the block's
# neighbours and stay timed.
if {[llength [get_ports -quiet rst_n]]} {
  set_false_path -from [get_ports rst_n] -through [all_registers -output_pins] -to [all_registers -data_pins]
  set block_outputs [get_ports -quiet {prdata* pready pslverr irq s_axis_chan_tready s_axis_rx_tready s_axis_prior_tready m_axis_llr_*}]
  set inner_outputs [delete_from_list [all_outputs] $block_outputs]
  if {[llength $inner_outputs]} {
    set_false_path -from [get_ports rst_n] -through [all_registers -output_pins] -to $inner_outputs
  }
}
