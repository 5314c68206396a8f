// Equalizer testbench at ADC_W = 6, OUT_W = 6, N_TAPS = 6, INTERP_TAPS = 4, N_BITS = 256
dv/eq/cfg/brd_eq_tb_cfg_a6_o6_t6_i4_n256_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
