// brd_eq_nco testbench at the shipped configuration
dv/eq/cfg/brd_eq_tb_cfg_default_pkg.sv
-f dv/eq/unit/nco/sources.f
