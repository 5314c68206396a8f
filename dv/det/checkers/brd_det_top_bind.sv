// Checker binding for brd_det_top
bind brd_det_top brd_det_top_checker #(
    .W     (W),
    .A     (A),
    .N_BITS(N_BITS)
) u_brd_det_top_checker (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .commit_pending(u_regs.commit_pending),
    .bank_copy     (u_regs.bank_copy)
);
