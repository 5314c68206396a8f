// brd_eq_ted against a mutated copy, for the equivalence proof of a mutant
module brd_eq_ted_miter
  import brd_eq_pkg::*;
#(
    localparam int ADC_W = 7,
    localparam int OUT_W = 8,
    localparam int N_BITS = 36480,
    localparam int X_W = ADC_W + 3
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input brd_eq_params_t [      READ_SLOTS-1:0]            in_units_params,
    input logic                                             fir_units_valid,
    input brd_eq_beat_t                                     fir_units_beat,
    input logic           [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] fir_units_y,
    input logic           [SAMPLES_PER_BEAT-1:0][  X_W-1:0] fir_ted_x,
    input logic                                             sync_units_valid,
    input brd_eq_mark_t                                     sync_units_mark
);

  typedef struct packed {
    logic nco_valid;
    logic [READ_ID_W-1:0] nco_read;
    logic [BEAT_W-1:0] nco_beat;
    logic signed [TE_W-1:0] nco_error;
    logic lms_valid;
    logic [GLOBAL_W-1:0] lms_global;
    logic lms_first;
    logic lms_update;
    logic [MU_W-1:0] lms_mu;
    logic [SAMPLES_PER_BEAT-1:0][1:0] lms_sign;
    logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] lms_x;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic started = 1'b0;

  brd_eq_ted #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_BITS(N_BITS)
  ) u_original (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .fir_units_valid (fir_units_valid),
      .fir_units_beat  (fir_units_beat),
      .fir_units_y     (fir_units_y),
      .fir_ted_x       (fir_ted_x),
      .sync_units_valid(sync_units_valid),
      .sync_units_mark (sync_units_mark),
      .ted_nco_valid   (original.nco_valid),
      .ted_nco_read    (original.nco_read),
      .ted_nco_beat    (original.nco_beat),
      .ted_nco_error   (original.nco_error),
      .ted_lms_valid   (original.lms_valid),
      .ted_lms_global  (original.lms_global),
      .ted_lms_first   (original.lms_first),
      .ted_lms_update  (original.lms_update),
      .ted_lms_mu      (original.lms_mu),
      .ted_lms_sign    (original.lms_sign),
      .ted_lms_x       (original.lms_x)
  );

  brd_eq_ted_mutant #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_BITS(N_BITS)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .fir_units_valid (fir_units_valid),
      .fir_units_beat  (fir_units_beat),
      .fir_units_y     (fir_units_y),
      .fir_ted_x       (fir_ted_x),
      .sync_units_valid(sync_units_valid),
      .sync_units_mark (sync_units_mark),
      .ted_nco_valid   (mutant.nco_valid),
      .ted_nco_read    (mutant.nco_read),
      .ted_nco_beat    (mutant.nco_beat),
      .ted_nco_error   (mutant.nco_error),
      .ted_lms_valid   (mutant.lms_valid),
      .ted_lms_global  (mutant.lms_global),
      .ted_lms_first   (mutant.lms_first),
      .ted_lms_update  (mutant.lms_update),
      .ted_lms_mu      (mutant.lms_mu),
      .ted_lms_sign    (mutant.lms_sign),
      .ted_lms_x       (mutant.lms_x)
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Same power-up state in both copies
  // The two copies stand for one set of flops, so every register without a
  // reset starts from the same free value in both. Without this the copies
  // part on their own power-up contents (carried_q, previous_y_q), which
  // the decision chain keeps.
  logic same_start;

  assign same_start =
      u_original.ideal_partial_q == u_mutant.ideal_partial_q &&
      u_original.ideal_newest_q == u_mutant.ideal_newest_q &&
      u_original.ideal_middle_q == u_mutant.ideal_middle_q &&
      u_original.ideal_q == u_mutant.ideal_q &&
      u_original.wait_item == u_mutant.wait_item &&
      u_original.item_s1 == u_mutant.item_s1 &&
      u_original.read_s1 == u_mutant.read_s1 &&
      u_original.error_s1 == u_mutant.error_s1 &&
      u_original.item_s2 == u_mutant.item_s2 &&
      u_original.read_s2 == u_mutant.read_s2 &&
      u_original.square_s2 == u_mutant.square_s2 &&
      u_original.nearer_s2 == u_mutant.nearer_s2 &&
      u_original.hold_item_q == u_mutant.hold_item_q &&
      u_original.hold_read_q == u_mutant.hold_read_q &&
      u_original.hold_square_q == u_mutant.hold_square_q &&
      u_original.hold_nearer_q == u_mutant.hold_nearer_q &&
      u_original.item_s3 == u_mutant.item_s3 &&
      u_original.read_s3 == u_mutant.read_s3 &&
      u_original.has_next_s3 == u_mutant.has_next_s3 &&
      u_original.partial_s3 == u_mutant.partial_s3 &&
      u_original.first_difference_s3 == u_mutant.first_difference_s3 &&
      u_original.item_s3b == u_mutant.item_s3b &&
      u_original.read_s3b == u_mutant.read_s3b &&
      u_original.product_y_s3b == u_mutant.product_y_s3b &&
      u_original.product_ideal_s3b == u_mutant.product_ideal_s3b &&
      u_original.has_next_s3b == u_mutant.has_next_s3b &&
      u_original.least_s3b == u_mutant.least_s3b &&
      u_original.first_difference_s3b == u_mutant.first_difference_s3b &&
      u_original.item_s4 == u_mutant.item_s4 &&
      u_original.read_s4 == u_mutant.read_s4 &&
      u_original.has_next_s4 == u_mutant.has_next_s4 &&
      u_original.first_difference_s4 == u_mutant.first_difference_s4 &&
      u_original.later_difference_s4 == u_mutant.later_difference_s4 &&
      u_original.low_product_s4 == u_mutant.low_product_s4 &&
      u_original.high_product_s4 == u_mutant.high_product_s4 &&
      u_original.entered_y_q == u_mutant.entered_y_q &&
      u_original.mark_beat_q == u_mutant.mark_beat_q &&
      u_original.mark_last_q == u_mutant.mark_last_q &&
      u_original.mark_full_last_q == u_mutant.mark_full_last_q &&
      u_original.mark_force_q == u_mutant.mark_force_q &&
      u_original.mark_value_q == u_mutant.mark_value_q &&
      u_original.after_mark_s4 == u_mutant.after_mark_s4 &&
      u_original.data_s4 == u_mutant.data_s4 &&
      u_original.all_data_s4 == u_mutant.all_data_s4 &&
      u_original.forced_s4 == u_mutant.forced_s4 &&
      u_original.forced_value_s4 == u_mutant.forced_value_s4 &&
      u_original.carried_q == u_mutant.carried_q &&
      u_original.previous_y_q == u_mutant.previous_y_q &&
      u_original.item_s5 == u_mutant.item_s5 &&
      u_original.read_s5 == u_mutant.read_s5 &&
      u_original.bits_s5 == u_mutant.bits_s5 &&
      u_original.positive_s5 == u_mutant.positive_s5 &&
      u_original.data_s5 == u_mutant.data_s5 &&
      u_original.error_s5 == u_mutant.error_s5 &&
      u_original.update_s5 == u_mutant.update_s5 &&
      u_original.product_s5 == u_mutant.product_s5 &&
      u_original.sign_s5 == u_mutant.sign_s5 &&
      u_original.read_s6 == u_mutant.read_s6 &&
      u_original.beat_s6 == u_mutant.beat_s6 &&
      u_original.minuend_s6 == u_mutant.minuend_s6 &&
      u_original.subtrahend_s6 == u_mutant.subtrahend_s6 &&
      u_original.read_s7 == u_mutant.read_s7 &&
      u_original.read_s8 == u_mutant.read_s8 &&
      u_original.beat_s7 == u_mutant.beat_s7 &&
      u_original.beat_s8 == u_mutant.beat_s8 &&
      u_original.sum_s7 == u_mutant.sum_s7 &&
      u_original.sum_s8 == u_mutant.sum_s8 &&
      original.nco_read == mutant.nco_read &&
      original.nco_beat == mutant.nco_beat &&
      original.nco_error == mutant.nco_error &&
      original.lms_global == mutant.lms_global &&
      original.lms_first == mutant.lms_first &&
      original.lms_update == mutant.lms_update &&
      original.lms_mu == mutant.lms_mu &&
      original.lms_sign == mutant.lms_sign &&
      original.lms_x == mutant.lms_x;

  // Equal state, the registers with a reset included
  logic same_state;

  assign same_state =
      same_start &&
      u_original.wait_valid == u_mutant.wait_valid &&
      u_original.valid_s1 == u_mutant.valid_s1 &&
      u_original.valid_s2 == u_mutant.valid_s2 &&
      u_original.hold_valid_q == u_mutant.hold_valid_q &&
      u_original.valid_s3 == u_mutant.valid_s3 &&
      u_original.valid_s3b == u_mutant.valid_s3b &&
      u_original.valid_s4 == u_mutant.valid_s4 &&
      u_original.mark_found_q == u_mutant.mark_found_q &&
      u_original.valid_s5 == u_mutant.valid_s5 &&
      u_original.valid_s6 == u_mutant.valid_s6 &&
      u_original.valid_s7 == u_mutant.valid_s7 &&
      u_original.valid_s8 == u_mutant.valid_s8 &&
      original.nco_valid == mutant.nco_valid &&
      original.lms_valid == mutant.lms_valid;

  // Word bounds of the original
  // An error is an 8-bit sample less a 10-bit ideal value, so it is never
  // -1024 and its square stays below 2^20. The metrics built from the squares
  // then fit the narrower casts of the mutants. The bounds and the equal state
  // are asserted as well, so that induction can use them.
  localparam int IDEAL_W = 10;
  localparam int ERROR_W = ((OUT_W > IDEAL_W) ? OUT_W : IDEAL_W) + 1;
  localparam int SQUARE_W = 2 * ERROR_W - 1;
  localparam int METRIC_W = SQUARE_W + 1;
  localparam int PATHS = 8;

  function automatic logic in_range(input logic signed [METRIC_W-1:0] difference);
    return difference[METRIC_W-1] == difference[METRIC_W-2];
  endfunction

  logic bounded_s1;
  logic bounded_s2;
  logic bounded_hold;
  logic bounded_s3;
  logic bounded_s3b;
  logic bounded_s4;

  always_comb begin
    bounded_s1   = 1'b1;
    bounded_s2   = 1'b1;
    bounded_hold = 1'b1;
    bounded_s3   = 1'b1;
    bounded_s3b  = 1'b1;
    bounded_s4   = 1'b1;
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      for (int path = 0; path < PATHS; path++) begin
        bounded_s1 &= u_original.error_s1[sample][path] != {1'b1, {(ERROR_W - 1) {1'b0}}};
        bounded_s2 &= !u_original.square_s2[sample][path][SQUARE_W-1];
        bounded_hold &= !u_original.hold_square_q[sample][path][SQUARE_W-1];
      end
      for (int p1 = 0; p1 < 2; p1++) begin
        for (int p2 = 0; p2 < 2; p2++) begin
          bounded_s3 &= in_range(u_original.first_difference_s3[sample][p1][p2]);
          bounded_s3b &= in_range(u_original.first_difference_s3b[sample][p1][p2]);
          bounded_s4 &= in_range(u_original.first_difference_s4[sample][p1][p2]);
        end
        for (int b0 = 0; b0 < 2; b0++) begin
          bounded_s3b &= !u_original.least_s3b[sample][p1][b0][METRIC_W-1];
          for (int b1 = 0; b1 < 2; b1++) begin
            bounded_s3 &= !u_original.partial_s3[sample][b0][b1][p1][METRIC_W-1];
          end
        end
      end
    end
  end

  // Reset in the first cycle, then every output and register in every cycle
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same_start);
    end
    if (started) begin
      assert (original == mutant);
      assert (same_state);
      if (u_original.valid_s1) assert (bounded_s1);
      if (u_original.valid_s2) assert (bounded_s2);
      if (u_original.hold_valid_q) assert (bounded_hold);
      if (u_original.valid_s3) assert (bounded_s3);
      if (u_original.valid_s3b) assert (bounded_s3b);
      if (u_original.valid_s4) assert (bounded_s4);
    end
  end

endmodule
