// Shared packages, wrappers, units leaf first, brd_top last
rtl/brd_gf_pkg.sv
rtl/brd_pkg.sv
rtl/brd_rst_sync.sv
rtl/brd_ram_sp.sv
rtl/brd_in_buffers.sv
rtl/brd_in.sv
rtl/brd_mem_addr.sv
rtl/brd_mem_rotate.sv
rtl/brd_mem.sv
rtl/brd_vnu_coef.sv
rtl/brd_vnu_expand.sv
rtl/brd_vnu_sort.sv
rtl/brd_vnu_issue.sv
rtl/brd_vnu_retire.sv
rtl/brd_vnu.sv
rtl/brd_cnu_gen.sv
rtl/brd_cnu_lane.sv
rtl/brd_cnu.sv
rtl/brd_sched.sv
rtl/brd_term_exponent.sv
rtl/brd_term_load.sv
rtl/brd_term_work.sv
rtl/brd_term.sv
rtl/brd_out_fifo.sv
rtl/brd_out_regs.sv
rtl/brd_out_staging.sv
rtl/brd_out.sv
rtl/brd_top.sv
