// Detector testbench at the shipped configuration
dv/det/cfg/brd_det_tb_cfg_default_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
-f dv/det/tb/tb.f
