// Detector testbench at SAMPLE_W = 6, W = 48, A = 12, E = 8, N_BITS = 776
dv/det/cfg/brd_det_tb_cfg_s6_w48_e8_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
