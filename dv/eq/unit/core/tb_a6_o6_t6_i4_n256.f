// brd_eq_core testbench at configuration a6_o6_t6_i4_n256
dv/eq/cfg/brd_eq_tb_cfg_a6_o6_t6_i4_n256_pkg.sv
-f dv/eq/unit/core/sources.f
