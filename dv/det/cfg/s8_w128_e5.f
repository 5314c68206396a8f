// Detector testbench at SAMPLE_W = 8, W = 128, A = 24, E = 5, N_BITS = 4,096
dv/det/cfg/brd_det_tb_cfg_s8_w128_e5_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
