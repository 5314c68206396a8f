// brd_vnu and its testbench, after a configuration list
+incdir+dv/model/include
rtl/brd_gf_pkg.sv
rtl/brd_pkg.sv
rtl/brd_ram_sp.sv
rtl/brd_vnu_coef.sv
rtl/brd_vnu_expand.sv
rtl/brd_vnu_sort.sv
rtl/brd_vnu_issue.sv
rtl/brd_vnu_retire.sv
rtl/brd_vnu.sv
dv/checkers/brd_vnu_checker.sv
dv/checkers/brd_vnu_bind.sv
dv/unit/vnu/brd_vnu_tb.sv
