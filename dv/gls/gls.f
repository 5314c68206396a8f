// RTL packages that the testbenches import, beside a netlist of brd_top
+define+BRD_TB_NETLIST
rtl/brd_gf_pkg.sv
rtl/brd_pkg.sv
