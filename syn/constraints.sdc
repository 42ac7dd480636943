# 425 MHz frame clock, in picoseconds
set clk_period 2350
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# PORTS
# Both neighbors are assumed to launch and capture with a fifth of the period outside the block,
# and so is every module laid out apart from its unit (interface specification, Builds and clock).
# The outside registers sit at the leaves of a clock tree like ours, so port delays count from the
# clock at one of our own registers. That is the ideal edge until the tree is built, and the tree's
# delay at each corner after it. A fixed latency for the outside registers fits one corner only
# (150 ps against a tree of 168 ps at WC and 70 ps at BC in tic_ingest), and hold repair then pads
# every output at BC.
set io_max [expr {$clk_period * 0.2}]
set io_clock [list -clock clk_i]
set leaf [lindex [all_registers -clock_pins] 0]
if { $leaf ne "" } {
  lappend io_clock -reference_pin $leaf
}
set data_inputs [all_inputs -no_clocks]
set_input_delay {*}$io_clock -max $io_max $data_inputs
set_input_delay {*}$io_clock -min 0 $data_inputs
set_output_delay {*}$io_clock -max $io_max [all_outputs]
set_output_delay {*}$io_clock -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# The reset input is asynchronous and is released through the reset synchronizer.
set reset [get_ports -quiet rst_ni]
if { [llength $reset] } {
  set_false_path -from $reset
}
