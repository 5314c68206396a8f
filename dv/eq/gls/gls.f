// Equalizer package that the testbenches import, beside a netlist of
// brd_eq_top
rtl/eq/brd_eq_pkg.sv
