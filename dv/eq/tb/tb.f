// Equalizer top-level testbench
+incdir+dv/model/include
+incdir+dv/eq/tb
dv/eq/tb/brd_eq_tb_pkg.sv
dv/eq/tb/brd_eq_top_tb.sv
