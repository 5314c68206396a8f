# Layout constraints of brd_top, those of synthesis with every port timed
# against a virtual clock, plus the reset input

source [file join [file dirname $::env(SDC_FILE)] .. brd_top.sdc]

# Port clock
# The neighbouring blocks launch and capture from a tree like ours, so the
# port delays are taken against a virtual clock whose source latency is fixed
# at the insertion delay that our tree gives most registers at WC. Against clk
# at the port, hold repair padded every input with the whole insertion delay
# (about 527 ps), and the padding on the APB decode cost setup. The latency is
# fixed rather than following the tree, because a following clock is
# bracketed by the earliest and latest register and put the output hold
# checks a nanosecond late.
set port_clock_latency 540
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
# Synthesis leaves rst_n untimed. Here it is timed like the other inputs into
# the two flops of the reset synchronizer, and the tree behind them is
# buffered after placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
