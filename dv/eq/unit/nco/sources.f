// The equalizer front and its testbench, after a configuration package
rtl/eq/brd_eq_pkg.sv
rtl/eq/brd_eq_interp_pkg.sv
rtl/eq/brd_eq_in.sv
rtl/eq/brd_eq_nco.sv
rtl/eq/brd_eq_interp.sv
dv/eq/unit/nco/brd_eq_nco_tb.sv
dv/eq/checkers/brd_eq_in_checker.sv
dv/eq/checkers/brd_eq_in_bind.sv
dv/eq/checkers/brd_eq_nco_checker.sv
dv/eq/checkers/brd_eq_nco_bind.sv
