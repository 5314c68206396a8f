// brd_eq_nco testbench at ADC_W = 6 and INTERP_TAPS = 4
dv/eq/cfg/brd_eq_tb_cfg_a6_o6_t6_i4_n256_pkg.sv
-f dv/eq/unit/nco/sources.f
