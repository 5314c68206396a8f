// Checker binding for brd_eq_out
bind brd_eq_out brd_eq_out_checker #(
    .OUT_W(OUT_W),
    .DEPTH(DEPTH)
) u_brd_eq_out_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_units_params    (in_units_params),
    .fir_units_valid    (fir_units_valid),
    .fir_units_beat     (fir_units_beat),
    .nco_out_issue      (nco_out_issue),
    .out_nco_ready      (out_nco_ready),
    .out_in_release     (out_in_release),
    .out_in_release_read(out_in_release_read),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tlast       (m_axis_tlast),
    .m_axis_tuser       (m_axis_tuser),
    .out_regs_done      (out_regs_done),
    .out_regs_found     (out_regs_found),
    .out_regs_short     (out_regs_short),
    .out_regs_miss      (out_regs_miss),
    .push_valid         (push_valid),
    .reserved           (reserved)
);
