// Checker binding for brd_eq_core
bind brd_eq_core brd_eq_core_checker #(
    .N_TAPS(N_TAPS)
) u_brd_eq_core_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_units_params  (in_units_params),
    .in_units_load_coef(in_units_load_coef),
    .interp_fir_valid (interp_fir_valid),
    .interp_fir_beat  (interp_fir_beat),
    .sync_units_valid (sync_units_valid),
    .sync_units_mark  (sync_units_mark),
    .ted_nco_valid    (ted_nco_valid),
    .ted_nco_read     (ted_nco_read),
    .ted_nco_beat     (ted_nco_beat),
    .lms_nco_resolved (lms_nco_resolved),
    .hold_release     (u_ted.release_hold),
    .hold_next_end    (u_ted.item_s2.end_token),
    .hold_read        (u_ted.hold_item_q.read),
    .hold_next_read   (u_ted.item_s2.read),
    .hold_beat        (u_ted.hold_item_q.beat),
    .hold_next_beat   (u_ted.item_s2.beat),
    .chain_valid      (u_ted.valid_s4),
    .chain_read       (u_ted.item_s4.read),
    .chain_beat       (u_ted.item_s4.beat),
    .chain_last       (!u_ted.has_next_s4),
    .chain_modes_current(
        u_ted.after_mark_s4 == (u_ted.mark_found_q[u_ted.item_s4.read] &&
                                u_ted.item_s4.beat > u_ted.mark_beat_q[u_ted.item_s4.read]) &&
        u_ted.data_s4 == (u_ted.after_mark_s4 &&
                          u_ted.item_s4.beat <= u_ted.mark_last_q[u_ted.item_s4.read]) &&
        (!u_ted.data_s4 ||
         u_ted.all_data_s4 == (u_ted.item_s4.beat < u_ted.mark_last_q[u_ted.item_s4.read] ||
                               (u_ted.item_s4.beat == u_ted.mark_last_q[u_ted.item_s4.read] &&
                                u_ted.mark_full_last_q[u_ted.item_s4.read]))) &&
        u_ted.forced_s4 == ((u_ted.mark_found_q[u_ted.item_s4.read] &&
                             u_ted.item_s4.beat == u_ted.mark_beat_q[u_ted.item_s4.read]) ?
                            u_ted.mark_force_q[u_ted.item_s4.read] : '0) &&
        (u_ted.forced_s4 & (u_ted.forced_value_s4 ^ u_ted.mark_value_q[u_ted.item_s4.read])) == '0),
    .lms_load         (u_lms.load),
    .lms_store        (u_lms.store),
    .lms_take_stored  (u_lms.take_stored),
    .lms_apply        (u_lms.apply),
    .lms_single_next  (u_lms.single_next),
    .lms_dropping     (u_lms.dropping_q),
    .lms_pair_fits    (u_lms.pair_fits),
    .lms_single_leaves(u_lms.single_leaves),
    .lms_pair_acc     ({u_lms.acc_q[(N_TAPS-1)/2+1], u_lms.acc_q[(N_TAPS-1)/2-1]}),
    .lms_pair_step    (u_lms.head_q.pair),
    .lms_stored       (u_lms.stored_q),
    .lms_head_valid   (u_lms.head_valid_q),
    .lms_head_global  (u_lms.head_q.global_beat),
    .lms_fir_next     (u_lms.fir_next_q),
    .lms_stage_valid  (u_lms.valid_q),
    .lms_stage_update ({u_lms.control_q[5].update, u_lms.control_q[4].update,
                        u_lms.control_q[3].update, u_lms.control_q[2].update,
                        u_lms.control_q[1].update}),
    .lms_stage_global ({u_lms.control_q[5].global_beat, u_lms.control_q[4].global_beat,
                        u_lms.control_q[3].global_beat, u_lms.control_q[2].global_beat,
                        u_lms.control_q[1].global_beat}),
    .lms_acc          (u_lms.acc_q)
);
