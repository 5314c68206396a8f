// Equalizer testbench at ADC_W = 7, OUT_W = 6, N_TAPS = 8, INTERP_TAPS = 6, N_BITS = 1,024
dv/eq/cfg/brd_eq_tb_cfg_a7_o6_t8_i6_n1024_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
