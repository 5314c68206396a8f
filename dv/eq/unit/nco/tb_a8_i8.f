// brd_eq_nco testbench at ADC_W = 8 and INTERP_TAPS = 8
dv/eq/cfg/brd_eq_tb_cfg_a8_o8_t14_i8_n512_pkg.sv
-f dv/eq/unit/nco/sources.f
