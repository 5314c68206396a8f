// brd_cnu and its testbench, after a configuration list
+incdir+dv/model/include
rtl/brd_gf_pkg.sv
rtl/brd_pkg.sv
rtl/brd_cnu_gen.sv
rtl/brd_cnu_lane.sv
rtl/brd_cnu.sv
dv/checkers/brd_cnu_checker.sv
dv/checkers/brd_cnu_bind.sv
dv/unit/cnu/brd_cnu_tb.sv
