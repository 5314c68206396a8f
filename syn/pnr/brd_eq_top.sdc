# Layout constraints of brd_eq_top: those of synthesis, with every port
# timed against a virtual clock and the reset input timed as well

source [file join [file dirname $::env(SDC_FILE)] .. brd_eq_top.sdc]

# Port clock
# The neighbours launch and capture from a tree like ours, so the ports are
# timed against a virtual clock whose source latency is fixed at the
# insertion delay of our tree at WC.
set port_clock_latency 420
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks clk_ports]

unset_input_delay -clock clk $data_inputs
unset_output_delay -clock clk [all_outputs]

set port_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $io_max_delay $port_inputs
set_input_delay -clock clk_ports -min $input_min_delay $port_inputs
set_output_delay -clock clk_ports -max $io_max_delay [all_outputs]
set_output_delay -clock clk_ports -min $output_min_delay [all_outputs]

# Reset input
# It reaches only the two flops of the reset synchronizer, and the tree
# behind them is buffered after placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
