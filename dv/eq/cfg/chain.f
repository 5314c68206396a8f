// Equalizer into the detector into the decoder, all at their shipped sizes
-f rtl/brd_cfg.f
-f rtl/brd_units.f
-f dv/checkers/checkers.f
dv/det/cfg/brd_det_tb_cfg_default_pkg.sv
-f rtl/det/brd_det.f
-f dv/det/checkers/checkers.f
dv/eq/cfg/brd_eq_tb_cfg_default_pkg.sv
-f rtl/eq/brd_eq.f
-f dv/eq/checkers/checkers.f
+incdir+dv/model/include
+incdir+dv/tb
+incdir+dv/det/tb
+incdir+dv/eq/tb
dv/tb/brd_tb_pkg.sv
dv/det/tb/brd_det_tb_pkg.sv
dv/eq/tb/brd_eq_tb_pkg.sv
dv/eq/tb/brd_eq_chain_tb.sv
