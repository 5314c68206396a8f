// brd_eq_core testbench at configuration a8_o7_t12_i4_n2048
dv/eq/cfg/brd_eq_tb_cfg_a8_o7_t12_i4_n2048_pkg.sv
-f dv/eq/unit/core/sources.f
