// Cover points of the equalizer's test plan, bound into brd_eq_top
module brd_eq_cover_checker
  import brd_eq_pkg::*;
#(
    parameter int N_TAPS = 10
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // Modes, ZPS at the FIR output and the others at the decisions
    input logic                                     mode_zps,
    input logic                                     mode_valid,
    input logic                                     mode_acq,
    input logic                                     mode_sync,
    input logic                                     mode_data,
    input logic                                     mode_after_mark,
    // Mark search
    input logic                                     sync_missed,
    input logic                                     sync_end_token,
    input logic                                     sync_units_valid,
    input brd_eq_mark_t                             sync_units_mark,
    // Read outcome
    input logic                                     out_regs_done,
    input logic                                     out_regs_found,
    input logic                                     out_regs_short,
    input logic                                     out_regs_miss,
    input logic                                     in_regs_length_error,
    // Window and beat issue
    input logic                                     in_nco_valid,
    input logic                                     nco_in_ready,
    input logic                                     issue_beat,
    input logic                                     issue_waits_for_input,
    input logic  [PERIOD_W-1:0]                     head_period,
    // Output credit
    input logic                                     out_credit_limit,
    // Integrator
    input logic                                     loop_step,
    input logic  [FREQ_W-1:0]                       loop_freq,
    input logic signed [FREQ_W+2:0]                 loop_step_high,
    input logic signed [FREQ_W+2:0]                 loop_step_low,
    // Zero-phase start
    input logic                                     cordic_launch,
    input logic                                     cordic_i_negative,
    input logic                                     cordic_q_negative,
    // LMS
    input logic                                     lms_load
);

  localparam int FREQ_SUM_W = FREQ_W + 4;

  // Integrator clamp, as the loop decides it
  logic signed [FREQ_SUM_W-1:0] freq_above_max;
  logic signed [FREQ_SUM_W-1:0] freq_from_min;
  logic loop_clamp_high;
  logic loop_clamp_low;

  assign freq_above_max = $signed(FREQ_SUM_W'(loop_freq)) + FREQ_SUM_W'(loop_step_high);
  assign freq_from_min = $signed(FREQ_SUM_W'(loop_freq)) + FREQ_SUM_W'(loop_step_low);
  assign loop_clamp_low = loop_step && freq_from_min < 0;
  assign loop_clamp_high = loop_step && freq_from_min >= 0 && freq_above_max >= 0;

  // LMS clamp of a single tap
  // Modes
  c_mode_zps: cover property (@(posedge clk) disable iff (!rst_n) mode_zps);
  c_mode_acq: cover property (@(posedge clk) disable iff (!rst_n) mode_valid && mode_acq);
  c_mode_sync: cover property (@(posedge clk) disable iff (!rst_n) mode_valid && mode_sync);
  c_mode_data: cover property (@(posedge clk) disable iff (!rst_n) mode_valid && mode_data);
  c_mode_drain: cover property (@(posedge clk) disable iff (!rst_n)
      mode_valid && mode_after_mark && !mode_data);

  // Event table
  c_mark_found: cover property (@(posedge clk) disable iff (!rst_n) out_regs_done && out_regs_found);
  c_miss_by_sync_beats: cover property (@(posedge clk) disable iff (!rst_n) sync_missed && !sync_end_token);
  c_miss_by_early_end: cover property (@(posedge clk) disable iff (!rst_n) sync_missed && sync_end_token);
  c_miss_reported: cover property (@(posedge clk) disable iff (!rst_n) out_regs_done && out_regs_miss);
  c_short_read: cover property (@(posedge clk) disable iff (!rst_n) out_regs_done && out_regs_short);
  c_length_error: cover property (@(posedge clk) disable iff (!rst_n) in_regs_length_error);

  // Mark offsets
  function automatic logic mark_at(input logic [2:0] offset);
    return sync_units_valid && sync_units_mark.found && sync_units_mark.offset == offset;
  endfunction

  c_mark_offset_0: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd0));
  c_mark_offset_1: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd1));
  c_mark_offset_2: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd2));
  c_mark_offset_3: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd3));
  c_mark_offset_4: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd4));
  c_mark_offset_5: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd5));
  c_mark_offset_6: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd6));
  c_mark_offset_7: cover property (@(posedge clk) disable iff (!rst_n) mark_at(3'd7));

  // Rate change
  // At T < 1 a beat of ADC samples yields more than one interpolated beat, so
  // the input is held while the issue runs at full rate. At T > 1 an input
  // beat is taken in a cycle in which the head beat still lacks its last tap.
  c_input_hold_fast: cover property (@(posedge clk) disable iff (!rst_n)
      in_nco_valid && !nco_in_ready && issue_beat && head_period < PERIOD_ONE);
  c_output_bubble_slow: cover property (@(posedge clk) disable iff (!rst_n)
      in_nco_valid && nco_in_ready && issue_waits_for_input && head_period > PERIOD_ONE);

  // Output queue at its credit limit
  c_out_credit_limit: cover property (@(posedge clk) disable iff (!rst_n) out_credit_limit);

  // Coefficient load
  c_coef_load: cover property (@(posedge clk) disable iff (!rst_n) lms_load);

  // CORDIC quadrants of a window's (I, Q)
  c_cordic_first: cover property (@(posedge clk) disable iff (!rst_n)
      cordic_launch && !cordic_i_negative && !cordic_q_negative);
  c_cordic_second: cover property (@(posedge clk) disable iff (!rst_n)
      cordic_launch && cordic_i_negative && !cordic_q_negative);
  c_cordic_third: cover property (@(posedge clk) disable iff (!rst_n)
      cordic_launch && cordic_i_negative && cordic_q_negative);
  c_cordic_fourth: cover property (@(posedge clk) disable iff (!rst_n)
      cordic_launch && !cordic_i_negative && cordic_q_negative);

  // Clamps
  c_loop_clamp_high: cover property (@(posedge clk) disable iff (!rst_n) loop_clamp_high);
  c_loop_clamp_low: cover property (@(posedge clk) disable iff (!rst_n) loop_clamp_low);

endmodule

bind brd_eq_top brd_eq_cover_checker #(
    .N_TAPS(N_TAPS)
) u_brd_eq_cover_checker (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .mode_valid            (u_core.u_ted.valid_s4 && !u_core.u_ted.item_s4.end_token),
    .mode_zps              (fir_units_valid && !fir_units_beat.end_token &&
                            (fir_units_beat.zps_a || fir_units_beat.zps_b)),
    .mode_acq              (u_core.u_ted.preamble && u_core.u_ted.item_s4.acq),
    .mode_sync             (u_core.u_ted.preamble && u_core.u_ted.item_s4.sync_window),
    .mode_data             (u_core.u_ted.data),
    .mode_after_mark       (u_core.u_ted.after_mark),
    .sync_missed           (u_sync.missed),
    .sync_end_token        (u_sync.control_s7.end_token),
    .sync_units_valid      (sync_units_valid),
    .sync_units_mark       (sync_units_mark),
    .out_regs_done         (out_regs_done),
    .out_regs_found        (out_regs_found),
    .out_regs_short        (out_regs_short),
    .out_regs_miss         (out_regs_miss),
    .in_regs_length_error  (in_regs_length_error),
    .in_nco_valid          (in_nco_valid),
    .nco_in_ready          (nco_in_ready),
    .issue_beat            (u_nco.issue_beat),
    .issue_waits_for_input (u_nco.head_valid && !u_nco.beyond_read && u_nco.window_count <= u_nco.need &&
                            out_nco_ready),
    .head_period           (u_nco.fifo_head.period),
    .out_credit_limit      (u_out.reserved == $bits(u_out.reserved)'(u_out.DEPTH)),
    .loop_step             (u_nco.loop_valid_l2),
    .loop_freq             (u_nco.loop_freq),
    .loop_step_high        (u_nco.loop_step_high_l2),
    .loop_step_low         (u_nco.loop_step_low_l2),
    .cordic_launch         (u_zps.launch_s3),
    .cordic_i_negative     ($signed(u_zps.sum_i_s3) < 0),
    .cordic_q_negative     ($signed(u_zps.sum_q_s3) < 0),
    .lms_load              (u_core.u_lms.load)
);
