// brd_det_engine and its testbench, after a configuration package
+incdir+dv/model/include
rtl/det/brd_det_pkg.sv
rtl/brd_ram_sp.sv
rtl/det/brd_det_bmu.sv
rtl/det/brd_det_acs.sv
rtl/det/brd_det_slots.sv
rtl/det/brd_det_fwd.sv
rtl/det/brd_det_bwd.sv
rtl/det/brd_det_soft.sv
rtl/det/brd_det_engine.sv
dv/det/checkers/brd_det_engine_checker.sv
dv/det/checkers/brd_det_engine_bind.sv
dv/det/checkers/brd_det_acs_checker.sv
dv/det/checkers/brd_det_acs_bind.sv
dv/det/unit/engine/brd_det_engine_tb.sv
