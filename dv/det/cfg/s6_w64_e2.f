// Detector testbench at SAMPLE_W = 6, W = 64, A = 16, E = 2, N_BITS = 1,024
dv/det/cfg/brd_det_tb_cfg_s6_w64_e2_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
