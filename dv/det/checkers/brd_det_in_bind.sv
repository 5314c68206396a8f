// Checker binding for brd_det_in
bind brd_det_in brd_det_in_checker #(
    .SAMPLE_W(SAMPLE_W),
    .W       (W),
    .A       (A),
    .E       (E),
    .N_BITS  (N_BITS)
) u_brd_det_in_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tlast        (s_axis_tlast),
    .s_axis_tuser        (s_axis_tuser),
    .regs_in_active_bank (regs_in_active_bank),
    .in_regs_open        (in_regs_open),
    .in_regs_open_bank   (in_regs_open_bank),
    .in_regs_sector_done (in_regs_sector_done),
    .in_regs_length_error(in_regs_length_error),
    .in_regs_busy        (in_regs_busy),
    .in_engine_wr_en     (in_engine_wr_en),
    .in_engine_wr_slot   (in_engine_wr_slot),
    .in_engine_wr_row    (in_engine_wr_row),
    .in_engine_wr_data   (in_engine_wr_data),
    .in_engine_open      (in_engine_open),
    .in_engine_open_slot (in_engine_open_slot),
    .in_engine_open_info (in_engine_open_info),
    .in_engine_close     (in_engine_close),
    .in_engine_close_slot(in_engine_close_slot),
    .in_engine_close_info(in_engine_close_info),
    .engine_in_release   (engine_in_release)
);
