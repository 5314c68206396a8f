// brd_det_engine testbench at SAMPLE_W = 8, W = 192, A = 32
dv/det/cfg/brd_det_tb_cfg_default_pkg.sv
-f dv/det/unit/engine/sources.f
