// Detector: shared wrappers, package, units leaf first, brd_det_top last
rtl/brd_rst_sync.sv
rtl/brd_ram_sp.sv
rtl/det/brd_det_pkg.sv
rtl/det/brd_det_in.sv
rtl/det/brd_det_bmu.sv
rtl/det/brd_det_acs.sv
rtl/det/brd_det_slots.sv
rtl/det/brd_det_fwd.sv
rtl/det/brd_det_bwd.sv
rtl/det/brd_det_soft.sv
rtl/det/brd_det_engine.sv
rtl/det/brd_det_out.sv
rtl/det/brd_det_regs.sv
rtl/det/brd_det_top.sv
