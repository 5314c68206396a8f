// Checker binding for brd_det_out
bind brd_det_out brd_det_out_checker #(
    .E(E)
) u_brd_det_out_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .engine_out_ready    (engine_out_ready),
    .engine_out_window   (engine_out_window),
    .out_engine_rd_en    (out_engine_rd_en),
    .out_engine_rd_slot  (out_engine_rd_slot),
    .out_engine_rd_beat  (out_engine_rd_beat),
    .out_engine_rd_done  (out_engine_rd_done),
    .out_regs_window_done(out_regs_window_done),
    .out_regs_window_bank(out_regs_window_bank),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tlast        (m_axis_tlast),
    .m_axis_tuser        (m_axis_tuser),
    .fill                (fill),
    .reserved            (reserved),
    .flight_valid        (flight_valid)
);
