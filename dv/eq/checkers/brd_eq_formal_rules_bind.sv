// Checker binding of the proved rules of brd_eq_out
bind brd_eq_out brd_eq_formal_rules_checker #(
    .N_BITS(N_BITS),
    .DEPTH (DEPTH)
) u_brd_eq_formal_rules_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .nco_out_issue   (nco_out_issue),
    .fir_units_valid (fir_units_valid),
    .fir_units_beat  (fir_units_beat),
    .sync_units_valid(sync_units_valid),
    .sync_units_mark (sync_units_mark),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast),
    .exit_valid      (exit_valid),
    .exit_end_token  (exit_item.end_token),
    .exit_read       (exit_item.read),
    .exit_beat       (exit_item.beat),
    .head_valid      (head_valid),
    .head_read       (head.read),
    .reserved        (reserved),
    .delay_valid     (delay_valid),
    .pending_valid   (pending_valid),
    .push_valid      (push_valid),
    .memory_count    (u_fifo.memory_count)
);
