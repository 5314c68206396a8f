// Equalizer testbench at ADC_W = 8, OUT_W = 7, N_TAPS = 12, INTERP_TAPS = 4, N_BITS = 2,048
dv/eq/cfg/brd_eq_tb_cfg_a8_o7_t12_i4_n2048_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
