// Equalizer testbench at ADC_W = 6, OUT_W = 8, N_TAPS = 11, INTERP_TAPS = 8, N_BITS = 512
dv/eq/cfg/brd_eq_tb_cfg_a6_o8_t11_i8_n512_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
