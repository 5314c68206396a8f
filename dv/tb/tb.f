+incdir+dv/model/include
+incdir+dv/tb
dv/tb/brd_tb_pkg.sv
dv/tb/brd_tb.sv
