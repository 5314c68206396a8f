# Layout constraints of brd_top, those of synthesis plus the reset input

source [file join [file dirname $::env(SDC_FILE)] .. brd_top.sdc]

# Reset input
# Synthesis leaves rst_n untimed. Here it is timed into the two flops of the
# reset synchronizer, and the tree behind them is buffered after placement.
set_input_delay -clock clk -max $io_max_delay [get_ports rst_n]
set_input_delay -clock clk -min $input_min_delay [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
