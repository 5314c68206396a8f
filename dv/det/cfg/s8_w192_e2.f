// Detector testbench at SAMPLE_W = 8, W = 192, A = 32, E = 2, N_BITS = 36,480,
// the configuration of the layout
dv/det/cfg/brd_det_tb_cfg_s8_w192_e2_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
