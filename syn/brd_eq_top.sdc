# brd_eq_top at 480 MHz, times in ps and loads in fF

set clock_period 2083
set io_max_delay [expr {0.30 * $clock_period}]
set input_min_delay 50
set output_min_delay -20

create_clock -name clk -period $clock_period [get_ports clk]

# Data ports
# rst_n is left untimed, as in the decoder. It reaches only the reset
# synchronizer, and synthesis must not reshape the gates in front of it.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $input_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
