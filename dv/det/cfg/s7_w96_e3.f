// Detector testbench at SAMPLE_W = 7, W = 96, A = 20, E = 3, N_BITS = 2,000
dv/det/cfg/brd_det_tb_cfg_s7_w96_e3_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
