# 425 MHz frame clock, in picoseconds
set clk_period 2350
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# CLOCK TREE
# The registers on the other side of every port sit behind the same clock tree as ours. Ports are
# timed against a virtual clock whose source latency is the expected insertion delay, and clk_i
# carries the same latency as ideal latency until its tree is built. Without this, a port path is
# off by the whole tree after clock tree synthesis, and hold repair buffers every input.
set tree_latency 150
set_clock_latency $tree_latency [get_clocks clk_i]
create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

# PORTS
# Both neighbors are assumed to launch and capture with a fifth of the period outside the block.
set io_max [expr {$clk_period * 0.2}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $io_max $data_inputs
set_input_delay -clock clk_io -min 0 $data_inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# The reset input is asynchronous and is released through the reset synchronizer.
set_false_path -from [get_ports rst_ni]
