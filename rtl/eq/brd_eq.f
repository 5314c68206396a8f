// Equalizer: shared wrappers, packages, units leaf first, brd_eq_top last
rtl/brd_rst_sync.sv
rtl/eq/brd_eq_pkg.sv
rtl/eq/brd_eq_interp_pkg.sv
rtl/eq/brd_eq_in.sv
rtl/eq/brd_eq_nco.sv
rtl/eq/brd_eq_interp.sv
rtl/eq/brd_eq_window.sv
rtl/eq/brd_eq_fir.sv
rtl/eq/brd_eq_lms.sv
rtl/eq/brd_eq_ted.sv
rtl/eq/brd_eq_core.sv
rtl/eq/brd_eq_zps.sv
rtl/eq/brd_eq_sync.sv
rtl/eq/brd_eq_out_fifo.sv
rtl/eq/brd_eq_out.sv
rtl/eq/brd_eq_regs.sv
rtl/eq/brd_eq_top.sv
