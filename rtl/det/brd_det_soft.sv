// Soft output of an engine. For each symbol it forms L(v) from the alpha and
// beta differences, finds the hard decision z as the lowest v of least L,
// and scales the 15 deviations L(z XOR eta) - L(z) by the bank's GAIN and
// GAIN_SHIFT with rounding and saturation at 63. Symbols arrive last first, so
// an odd symbol waits for its even partner and the pair is written to its beat
// of the output slot.
module brd_det_soft
  import brd_det_pkg::*;
#(
    parameter int W = 192,
    localparam int SYMBOL_INDEX_W = $clog2(W / BITS_PER_SYMBOL),
    localparam int BEAT_INDEX_W = $clog2(W / SAMPLES_PER_BEAT)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  brd_det_params_t                                params   [2],
    input  logic                                           in_valid,
    input  logic                                           in_slot,
    input  logic                                           in_last,
    input  logic                                           in_bank,
    input  logic            [SYMBOL_INDEX_W-1:0]           in_symbol,
    input  logic            [    NUM_STATES-1:0][PM_W-1:0] in_alpha,
    input  logic            [    NUM_STATES-1:0][PM_W-1:0] in_beta,
    output logic                                           wr_en,
    output logic                                           wr_slot,
    output logic            [  BEAT_INDEX_W-1:0]           wr_beat,
    output logic            [        PAIR_W-1:0]           wr_data,
    output logic                                           done,
    output logic                                           done_slot
);

  localparam int METRIC_W = PM_W + 1;
  localparam int PRODUCT_W = GAIN_W + METRIC_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int STATE_W = $clog2(NUM_STATES);
  localparam int NUM_STAGES = 8;

  typedef logic signed [METRIC_W-1:0] metric_t;

  typedef struct packed {
    logic valid;
    logic slot;
    logic last;
    logic bank;
    logic [SYMBOL_INDEX_W-1:0] symbol;
  } control_t;

  typedef struct packed {
    metric_t value;
    logic [STATE_W-1:0] state;
  } candidate_t;

  // The right candidate wins only when strictly smaller, so ties keep the
  // lower state
  function automatic candidate_t better(input candidate_t left, input candidate_t right);
    return (right.value < left.value) ? right : left;
  endfunction

  // Stage control
  control_t control_in;
  control_t [NUM_STAGES:1] control_q;

  assign control_in = '{
          valid: in_valid,
          slot: in_slot,
          last: in_last,
          bank: in_bank,
          symbol: in_symbol
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= '0;
    end else begin
      control_q <= {control_q[NUM_STAGES-1:1], control_in};
    end
  end

  // Stage 1: alpha and beta differences
  logic [NUM_STATES-1:0][PM_W-1:0] alpha_difference_s1;
  logic [NUM_STATES-1:0][PM_W-1:0] beta_difference_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        alpha_difference_s1[state] <= in_alpha[state] - in_alpha[0];
        beta_difference_s1[state]  <= in_beta[state] - in_beta[0];
      end
    end
  end

  // Stage 2: symbol metrics
  metric_t [NUM_STATES-1:0] metric_s2;

  always_ff @(posedge clk) begin
    if (control_q[1].valid) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        metric_s2[state] <= metric_t'($signed(alpha_difference_s1[state])) +
            metric_t'($signed(beta_difference_s1[state]));
      end
    end
  end

  // Stage 3: least metric of each quarter
  candidate_t [NUM_STATES-1:0] leaf;
  candidate_t [3:0] quarter;
  candidate_t [3:0] quarter_s3;
  metric_t [NUM_STATES-1:0] metric_s3;

  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      leaf[state].value = metric_s2[state];
      leaf[state].state = STATE_W'(state);
    end
    for (int group = 0; group < 4; group++) begin
      quarter[group] =
          better(better(leaf[4*group], leaf[4*group+1]), better(leaf[4*group+2], leaf[4*group+3]));
    end
  end

  always_ff @(posedge clk) begin
    if (control_q[2].valid) begin
      quarter_s3 <= quarter;
      metric_s3  <= metric_s2;
    end
  end

  // Stage 4: hard decision
  candidate_t least;
  candidate_t least_s4;
  metric_t [NUM_STATES-1:0] metric_s4;

  assign least = better(better(quarter_s3[0], quarter_s3[1]), better(quarter_s3[2], quarter_s3[3]));

  always_ff @(posedge clk) begin
    if (control_q[3].valid) begin
      least_s4  <= least;
      metric_s4 <= metric_s3;
    end
  end

  // Stage 5: deviations from the decision, and the bank's gain
  logic [NUM_DEV-1:0][METRIC_W-1:0] deviation_s5;
  logic [STATE_W-1:0] decision_s5;
  logic [GAIN_W-1:0] gain_s5;
  logic [GAIN_SHIFT_W-1:0] gain_shift_s5;

  always_ff @(posedge clk) begin
    if (control_q[4].valid) begin
      for (int eta = 1; eta <= NUM_DEV; eta++) begin
        deviation_s5[eta-1] <= metric_s4[least_s4.state^STATE_W'(eta)] - least_s4.value;
      end
      decision_s5   <= least_s4.state;
      gain_s5       <= params[control_q[4].bank].gain;
      gain_shift_s5 <= params[control_q[4].bank].gain_shift;
    end
  end

  // Stage 6: gain, as four partial products
  // The gain reaches all 15 deviations, and a whole product behind that
  // fan-out missed the clock. We split both operands in two and leave the sum
  // of the four parts to stage 7, which has room for it.
  localparam int GAIN_LOW_W = GAIN_W / 2;
  localparam int GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int DEV_LOW_W = (METRIC_W + 1) / 2;
  localparam int PART_W = GAIN_HIGH_W + DEV_LOW_W;

  logic [NUM_DEV-1:0][3:0][PART_W-1:0] part_s6;
  logic [STATE_W-1:0] decision_s6;
  logic [GAIN_SHIFT_W-1:0] gain_shift_s6;

  always_ff @(posedge clk) begin
    if (control_q[5].valid) begin
      for (int eta = 0; eta < NUM_DEV; eta++) begin
        part_s6[eta][0] <= PART_W'(gain_s5[GAIN_LOW_W-1:0]) *
            PART_W'(deviation_s5[eta][DEV_LOW_W-1:0]);
        part_s6[eta][1] <= PART_W'(gain_s5[GAIN_LOW_W-1:0]) *
            PART_W'(deviation_s5[eta][METRIC_W-1:DEV_LOW_W]);
        part_s6[eta][2] <= PART_W'(gain_s5[GAIN_W-1:GAIN_LOW_W]) *
            PART_W'(deviation_s5[eta][DEV_LOW_W-1:0]);
        part_s6[eta][3] <= PART_W'(gain_s5[GAIN_W-1:GAIN_LOW_W]) *
            PART_W'(deviation_s5[eta][METRIC_W-1:DEV_LOW_W]);
      end
      decision_s6   <= decision_s5;
      gain_shift_s6 <= gain_shift_s5;
    end
  end

  // Stage 7: product and rounding
  logic [SUM_W-1:0] rounding;
  logic [NUM_DEV-1:0][SUM_W-1:0] sum_s7;
  logic [STATE_W-1:0] decision_s7;
  logic [GAIN_SHIFT_W-1:0] gain_shift_s7;

  assign rounding = (gain_shift_s6 == '0) ? '0 : SUM_W'(1) << (gain_shift_s6 - 1'b1);

  always_ff @(posedge clk) begin
    if (control_q[6].valid) begin
      for (int eta = 0; eta < NUM_DEV; eta++) begin
        sum_s7[eta] <= SUM_W'(part_s6[eta][0]) + (SUM_W'(part_s6[eta][1]) << DEV_LOW_W) +
            (SUM_W'(part_s6[eta][2]) << GAIN_LOW_W) +
            (SUM_W'(part_s6[eta][3]) << (GAIN_LOW_W + DEV_LOW_W)) + rounding;
      end
      decision_s7   <= decision_s6;
      gain_shift_s7 <= gain_shift_s6;
    end
  end

  // Stage 8: shift and saturation
  logic [NUM_DEV-1:0][SUM_W-1:0] scaled;
  logic [NUM_DEV-1:0][REL_W-1:0] reliability;
  logic [SYMBOL_W-1:0] symbol_s8;

  always_comb begin
    for (int eta = 0; eta < NUM_DEV; eta++) begin
      scaled[eta] = sum_s7[eta] >> gain_shift_s7;
      reliability[eta] = (scaled[eta] > SUM_W'(REL_MAX)) ? REL_W'(REL_MAX) : scaled[eta][REL_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (control_q[7].valid) begin
      symbol_s8 <= {reliability, decision_s7};
    end
  end

  // Pairing and slot write
  // The odd symbol of a pair comes first and is held until its partner.
  logic [SYMBOL_W-1:0] upper_symbol_q;

  always_ff @(posedge clk) begin
    if (control_q[8].valid && control_q[8].symbol[0]) begin
      upper_symbol_q <= symbol_s8;
    end
  end

  assign wr_en     = control_q[8].valid && !control_q[8].symbol[0];
  assign wr_slot   = control_q[8].slot;
  assign wr_beat   = BEAT_INDEX_W'(control_q[8].symbol >> 1);
  assign wr_data   = {upper_symbol_q, symbol_s8};
  assign done      = wr_en && control_q[8].last;
  assign done_slot = control_q[8].slot;

endmodule
