// The equalizer core and its testbench, after a configuration package
rtl/eq/brd_eq_pkg.sv
rtl/eq/brd_eq_window.sv
rtl/eq/brd_eq_fir.sv
rtl/eq/brd_eq_lms.sv
rtl/eq/brd_eq_ted.sv
rtl/eq/brd_eq_core.sv
dv/eq/checkers/brd_eq_core_checker.sv
dv/eq/checkers/brd_eq_core_bind.sv
dv/eq/unit/core/brd_eq_core_tb.sv
