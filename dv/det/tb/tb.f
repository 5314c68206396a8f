// Detector top-level testbench
+incdir+dv/model/include
+incdir+dv/det/tb
dv/det/tb/brd_det_tb_pkg.sv
dv/det/tb/brd_det_top_tb.sv
