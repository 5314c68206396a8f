// Checker binding for brd_eq_in
bind brd_eq_in brd_eq_in_checker #(
    .ADC_W (ADC_W),
    .N_TAPS(N_TAPS)
) u_brd_eq_in_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tlast        (s_axis_tlast),
    .s_axis_tuser        (s_axis_tuser),
    .regs_in_params      (regs_in_params),
    .regs_in_load_pending(regs_in_load_pending),
    .regs_in_shadow      (regs_in_shadow),
    .in_regs_load_taken  (in_regs_load_taken),
    .in_regs_read_open   (in_regs_read_open),
    .in_regs_length_error(in_regs_length_error),
    .in_units_params     (in_units_params),
    .in_units_load_coef  (in_units_load_coef),
    .out_in_release      (out_in_release),
    .out_in_release_read (out_in_release_read),
    .in_nco_valid        (in_nco_valid),
    .nco_in_ready        (nco_in_ready),
    .in_nco_samples      (in_nco_samples),
    .in_nco_ctrl         (in_nco_ctrl)
);
