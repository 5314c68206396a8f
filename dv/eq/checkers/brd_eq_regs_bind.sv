// Checker binding for brd_eq_regs
bind brd_eq_regs brd_eq_regs_checker u_brd_eq_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .regs_in_load_pending(regs_in_load_pending),
    .in_regs_load_taken  (in_regs_load_taken),
    .in_regs_length_error(in_regs_length_error),
    .out_regs_done       (out_regs_done),
    .out_regs_found      (out_regs_found),
    .out_regs_short      (out_regs_short),
    .out_regs_miss       (out_regs_miss),
    .counter_clear       (counter_clear),
    .read_count          (read_count),
    .sync_miss_count     (sync_miss_count),
    .short_read_count    (short_read_count),
    .length_error_count  (length_error_count)
);
