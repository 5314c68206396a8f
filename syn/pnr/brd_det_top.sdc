# Layout constraints of brd_det_top: those of synthesis, with every port
# timed against our own clock tree and the reset input timed as well

source [file join [file dirname $::env(SDC_FILE)] .. brd_det_top.sdc]

# Port reference
# The neighbouring blocks launch and capture from a tree like ours, so every
# port delay counts from the clock's arrival at the last flop of our reset
# synchronizer, which follows our tree at each corner.
set port_reference_pins [get_pins -quiet {u_rst_sync.rst_n_sync_q*/CLK}]
if {[llength $port_reference_pins] != 1} {
  error "expected one clock pin of the reset synchronizer's last flop, found [llength $port_reference_pins]"
}

unset_input_delay -clock clk $data_inputs
unset_output_delay -clock clk [all_outputs]

set port_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $port_reference_pins -max $io_max_delay $port_inputs
set_input_delay -clock clk -reference_pin $port_reference_pins -min $input_min_delay $port_inputs
set_output_delay -clock clk -reference_pin $port_reference_pins -max $io_max_delay [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference_pins -min $output_min_delay [all_outputs]

# Reset input
# It reaches only the two flops of the reset synchronizer, and the tree
# behind them is buffered after placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
