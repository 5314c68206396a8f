// brd_eq_core testbench at configuration a7_o6_t8_i6_n1024
dv/eq/cfg/brd_eq_tb_cfg_a7_o6_t8_i6_n1024_pkg.sv
-f dv/eq/unit/core/sources.f
