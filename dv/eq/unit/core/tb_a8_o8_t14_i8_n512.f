// brd_eq_core testbench at configuration a8_o8_t14_i8_n512
dv/eq/cfg/brd_eq_tb_cfg_a8_o8_t14_i8_n512_pkg.sv
-f dv/eq/unit/core/sources.f
