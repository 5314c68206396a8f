// RTL packages that the testbenches import, and the stand-in for the unit
// ports that the top-level testbench probes, beside a netlist of brd_top
rtl/brd_gf_pkg.sv
rtl/brd_pkg.sv
dv/gls/brd_gls_term_probe.sv
