// brd_eq_nco against a mutated copy, for the equivalence proof of a mutant

`define BRD_EQ_NCO_FLOPS(copy) { \
    copy.window_beats, copy.window_count, copy.window_base, copy.window_has_last, \
    copy.window_last_pos, copy.window_length_error, copy.window_read, \
    copy.loop_state, copy.loop_read, copy.loop_beat, copy.loop_gain_acq, copy.loop_reserved, \
    copy.loop_freq, copy.loop_period, copy.loop_pos, copy.read_bounds, \
    copy.read_kp_acq, copy.read_ki_acq, copy.read_kp_trk, copy.read_ki_trk, \
    copy.queue_entries, copy.queue_head, copy.queue_wr_ptr, copy.queue_rd_ptr, \
    copy.queue_count, copy.queue_push_beat, \
    copy.zps_held, copy.zps_jump_freq, copy.zps_jump_high, copy.zps_jump_low, copy.zps_jump_phase, \
    copy.ted_valid_r, copy.ted_read_r, copy.ted_beat_r, copy.ted_error_r, \
    copy.loop_valid_l1, copy.loop_flags_l1, copy.loop_prop_l1, copy.loop_step_l1, \
    copy.loop_jump_freq_l1, copy.loop_jump_high_l1, copy.loop_jump_low_l1, copy.loop_jump_phase_l1, \
    copy.loop_valid_l2, copy.loop_flags_l2, copy.loop_step_l2, copy.loop_step_high_l2, \
    copy.loop_step_low_l2, copy.loop_corr_l2, \
    copy.loop_valid_l3, copy.loop_flags_l3, copy.loop_inc_l3, \
    copy.loop_valid_l4, copy.loop_flags_l4, copy.loop_period_l4, copy.loop_lane_l4, \
    copy.fifo_entries, copy.fifo_head, copy.fifo_wr_ptr, copy.fifo_rd_ptr, copy.fifo_count, \
    copy.issue_count, copy.global_count, copy.lms_outstanding, \
    copy.valid_i0, copy.beat_i0, copy.snapshot_i0, copy.index_i0, copy.phase_i0, \
    copy.nco_interp_valid, copy.nco_interp_beat, copy.nco_interp_taps, copy.nco_interp_phase \
}

module brd_eq_nco_miter
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int INTERP_TAPS = 6
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input brd_eq_params_t  [      READ_SLOTS-1:0]            in_units_params,
    input logic                                              in_nco_valid,
    input logic            [SAMPLES_PER_BEAT-1:0][ADC_W-1:0] in_nco_samples,
    input brd_eq_in_ctrl_t                                   in_nco_ctrl,
    input logic                                              ted_nco_valid,
    input logic            [       READ_ID_W-1:0]            ted_nco_read,
    input logic            [          BEAT_W-1:0]            ted_nco_beat,
    input logic signed     [            TE_W-1:0]            ted_nco_error,
    input logic                                              zps_nco_valid,
    input logic            [       READ_ID_W-1:0]            zps_nco_read,
    input logic signed     [          FREQ_W-1:0]            zps_nco_freq,
    input logic signed     [        PERIOD_W-1:0]            zps_nco_phase,
    input logic                                              lms_nco_resolved,
    input logic                                              out_nco_ready
);

  localparam int FREQ_SHIFT = I_FRAC - P_FRAC;
  localparam int STEP_SUM_W = FREQ_W + 3;
  localparam logic signed [STEP_SUM_W-1:0] FREQ_MIN = STEP_SUM_W'({PERIOD_MIN, FREQ_SHIFT'(0)});
  localparam logic signed [STEP_SUM_W-1:0] FREQ_MAX = STEP_SUM_W'({PERIOD_MAX, FREQ_SHIFT'(0)});

  typedef logic [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0] taps_t;
  typedef logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] phases_t;

  logic original_in_ready;
  logic original_issue;
  logic original_valid;
  brd_eq_beat_t original_beat;
  taps_t original_taps;
  phases_t original_phase;
  logic mutant_in_ready;
  logic mutant_issue;
  logic mutant_valid;
  brd_eq_beat_t mutant_beat;
  taps_t mutant_taps;
  phases_t mutant_phase;
  logic started = 1'b0;

  brd_eq_nco #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_original (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .in_nco_valid    (in_nco_valid),
      .nco_in_ready    (original_in_ready),
      .in_nco_samples  (in_nco_samples),
      .in_nco_ctrl     (in_nco_ctrl),
      .ted_nco_valid   (ted_nco_valid),
      .ted_nco_read    (ted_nco_read),
      .ted_nco_beat    (ted_nco_beat),
      .ted_nco_error   (ted_nco_error),
      .zps_nco_valid   (zps_nco_valid),
      .zps_nco_read    (zps_nco_read),
      .zps_nco_freq    (zps_nco_freq),
      .zps_nco_phase   (zps_nco_phase),
      .lms_nco_resolved(lms_nco_resolved),
      .out_nco_ready   (out_nco_ready),
      .nco_out_issue   (original_issue),
      .nco_interp_valid(original_valid),
      .nco_interp_beat (original_beat),
      .nco_interp_taps (original_taps),
      .nco_interp_phase(original_phase)
  );

  brd_eq_nco_mutant #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .in_nco_valid    (in_nco_valid),
      .nco_in_ready    (mutant_in_ready),
      .in_nco_samples  (in_nco_samples),
      .in_nco_ctrl     (in_nco_ctrl),
      .ted_nco_valid   (ted_nco_valid),
      .ted_nco_read    (ted_nco_read),
      .ted_nco_beat    (ted_nco_beat),
      .ted_nco_error   (ted_nco_error),
      .zps_nco_valid   (zps_nco_valid),
      .zps_nco_read    (zps_nco_read),
      .zps_nco_freq    (zps_nco_freq),
      .zps_nco_phase   (zps_nco_phase),
      .lms_nco_resolved(lms_nco_resolved),
      .out_nco_ready   (out_nco_ready),
      .nco_out_issue   (mutant_issue),
      .nco_interp_valid(mutant_valid),
      .nco_interp_beat (mutant_beat),
      .nco_interp_taps (mutant_taps),
      .nco_interp_phase(mutant_phase)
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Outputs, from reset on
  // The two copies stand for one design before and after a one-line change,
  // so we start them from one power-up state. The data flops have no reset,
  // and from two free start states even two unchanged copies differ, for
  // example in the taps of an end token, which come from window beats that
  // were never written. Reset is held in the first cycle, and every input is
  // free after it.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (`BRD_EQ_NCO_FLOPS(u_original) == `BRD_EQ_NCO_FLOPS(u_mutant));
    end else begin
      assert (original_in_ready == mutant_in_ready);
      assert (original_issue == mutant_issue);
      assert (original_valid == mutant_valid);
      assert (original_beat == mutant_beat);
      assert (original_taps == mutant_taps);
      assert (original_phase == mutant_phase);
    end
  end

  // Induction aids
  // Every flop of the two copies stays equal. The mutant differs only where
  // from_min is zero, and there freq_sum is FREQ_MIN and above_max negative
  // as long as the three sums of L2 were built from one jump, so the jump
  // terms are checked from the ZPS capture through L1 to L2.
  always_comb begin
    if (started) begin
      assert (`BRD_EQ_NCO_FLOPS(u_original) == `BRD_EQ_NCO_FLOPS(u_mutant));
      if (u_original.zps_held) begin
        assert (u_original.zps_jump_high ==
                STEP_SUM_W'(u_original.zps_jump_freq) - FREQ_MAX - STEP_SUM_W'(1));
        assert (u_original.zps_jump_low == STEP_SUM_W'(u_original.zps_jump_freq) - FREQ_MIN);
      end
      if (u_original.loop_valid_l1) begin
        assert (u_original.loop_jump_high_l1 ==
                STEP_SUM_W'(u_original.loop_jump_freq_l1) - FREQ_MAX - STEP_SUM_W'(1));
        assert (u_original.loop_jump_low_l1 ==
                STEP_SUM_W'(u_original.loop_jump_freq_l1) - FREQ_MIN);
      end
      if (u_original.loop_valid_l2) begin
        assert (u_original.loop_step_l2 == FREQ_W'(u_original.loop_step_low_l2 + FREQ_MIN));
        assert (u_original.loop_step_high_l2 ==
                u_original.loop_step_low_l2 + FREQ_MIN - FREQ_MAX - STEP_SUM_W'(1));
      end
    end
  end

endmodule

`undef BRD_EQ_NCO_FLOPS
