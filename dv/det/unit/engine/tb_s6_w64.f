// brd_det_engine testbench at SAMPLE_W = 6, W = 64, A = 16
dv/det/cfg/brd_det_tb_cfg_s6_w64_e2_pkg.sv
-f dv/det/unit/engine/sources.f
