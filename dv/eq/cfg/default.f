// Equalizer testbench at the shipped configuration
dv/eq/cfg/brd_eq_tb_cfg_default_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
-f dv/eq/tb/tb.f
