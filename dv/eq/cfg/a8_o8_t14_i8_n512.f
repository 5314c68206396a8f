// Equalizer testbench at ADC_W = 8, OUT_W = 8, N_TAPS = 14, INTERP_TAPS = 8, N_BITS = 512
dv/eq/cfg/brd_eq_tb_cfg_a8_o8_t14_i8_n512_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
