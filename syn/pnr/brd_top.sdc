# Layout constraints of brd_top, those of synthesis plus the reset input, with
# every port timed against a virtual clock

source [file join [file dirname $::env(SDC_FILE)] .. brd_top.sdc]

# Port clock
# The port delays are moved from clk to a virtual clock, whose source latency
# the router keeps at the arrival of clk at our registers, as for a neighbour
# with a tree like ours. Timed against clk at the port, every input needed the
# whole insertion delay of the tree (about 500 ps) in hold buffers at BC, and
# those on the APB decode made it miss setup at WC by 45.7 ps.
create_clock -name clk_ports -period $clock_period
unset_input_delay -clock clk $data_inputs
unset_output_delay -clock clk [all_outputs]

set port_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $io_max_delay $port_inputs
set_input_delay -clock clk_ports -min $input_min_delay $port_inputs
set_output_delay -clock clk_ports -max $io_max_delay [all_outputs]
set_output_delay -clock clk_ports -min $output_min_delay [all_outputs]

# Reset input
# Synthesis leaves rst_n untimed. Here it is timed into the two flops of the
# reset synchronizer, and the tree behind them is buffered after placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
