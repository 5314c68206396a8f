// Eight-parallel FIR. Each beat takes one coefficient set from brd_eq_lms in
// the cycle it enters and registers it beside a window of its own samples and
// the last N_TAPS - 1 samples of the read. The next stage multiplies, and
// the tree sums each output sample with the rounding constant as an extra
// operand, two levels in its first stage and one in each after. The set
// leaves with the beat for the read-back. End tokens pass through in order
// with the beats.
module brd_eq_fir
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int OUT_W = 8,
    parameter int N_TAPS = 10,
    localparam int X_W = ADC_W + 3,
    localparam int OPERANDS = N_TAPS + 1,
    localparam int LEVELS = $clog2(OPERANDS),
    localparam int LATENCY = LEVELS + 1
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 interp_fir_valid,
    input  brd_eq_beat_t                                         interp_fir_beat,
    input  logic         [SAMPLES_PER_BEAT-1:0][      X_W-1:0]   interp_fir_x,
    input  logic         [          N_TAPS-1:0][   COEF_W-1:0]   lms_fir_coef,
    output logic                                                 fir_units_valid,
    output brd_eq_beat_t                                         fir_units_beat,
    output logic         [SAMPLES_PER_BEAT-1:0][    OUT_W-1:0]   fir_units_y,
    output logic         [SAMPLES_PER_BEAT-1:0][      X_W-1:0]   fir_ted_x,
    output logic         [          N_TAPS-1:0][   COEF_W-1:0]   fir_out_coef
);

  localparam int HISTORY = N_TAPS - 1;
  localparam int WINDOW = HISTORY + SAMPLES_PER_BEAT;
  localparam int PRODUCT_W = COEF_W + X_W;
  localparam int DIGITS = COEF_W / 2;
  localparam int SUM_W = PRODUCT_W + LEVELS;
  localparam int FIR_SHIFT = COEF_FRAC + 2 + ADC_W - OUT_W;
  localparam int PADDED = 1 << LEVELS;
  localparam logic signed [SUM_W-1:0] ROUNDING = SUM_W'(1) <<< (FIR_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] Y_MIN = -SUM_W'(1 << (OUT_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  if (COEF_W % 2 != 0) begin : gen_digits
    $error("COEF_W must be even for the radix-4 digits");
  end

  // Radix-4 digit of coefficient bits 2k + 1, 2k and 2k - 1, -2 to 2
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  // Beat record and valid along the stages
  logic [LATENCY:1] valid_q;
  brd_eq_beat_t [LATENCY:1] beat_q;
  logic [LATENCY:1][SAMPLES_PER_BEAT-1:0][X_W-1:0] x_q;
  logic [LATENCY:1][N_TAPS-1:0][COEF_W-1:0] coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], interp_fir_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (interp_fir_valid) begin
      beat_q[1] <= interp_fir_beat;
      x_q[1]    <= interp_fir_x;
      coef_q[1] <= lms_fir_coef;
    end
    for (int stage = 2; stage <= LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        beat_q[stage] <= beat_q[stage-1];
        x_q[stage]    <= x_q[stage-1];
        coef_q[stage] <= coef_q[stage-1];
      end
    end
  end

  // Sample window
  logic [WINDOW-1:0][X_W-1:0] window;
  logic interp_fir_formed;

  assign interp_fir_formed = interp_fir_valid && !interp_fir_beat.end_token;

  brd_eq_window #(
      .SAMPLE_W(X_W),
      .HISTORY (HISTORY),
      .SAMPLES (SAMPLES_PER_BEAT)
  ) u_window (
      .clk       (clk),
      .in_valid  (interp_fir_formed),
      .in_first  (interp_fir_beat.first),
      .in_samples(interp_fir_x),
      .window    (window)
  );

  // Stage 1: operands
  // Each coefficient bit feeds the multipliers of all eight samples, and
  // recoding it there cost most of the product stage in fan-out. We register
  // the radix-4 digits instead, so the product stage starts from their flops.
  logic [WINDOW-1:0][X_W-1:0] window_s1;
  digit_t [N_TAPS-1:0][DIGITS-1:0] digit_s1;

  always_ff @(posedge clk) begin
    if (interp_fir_valid) begin
      window_s1 <= window;
      for (int tap = 0; tap < N_TAPS; tap++) begin
        for (int digit = 0; digit < DIGITS; digit++) begin
          logic high;
          logic middle;
          logic low;
          high = lms_fir_coef[tap][2*digit+1];
          middle = lms_fir_coef[tap][2*digit];
          low = (digit == 0) ? 1'b0 : lms_fir_coef[tap][2*digit-1];
          digit_s1[tap][digit].negative <= high;
          digit_s1[tap][digit].one <= middle ^ low;
          digit_s1[tap][digit].two <= (high && !middle && !low) || (!high && middle && low);
        end
      end
    end
  end

  // Stage 2: products
  // A negative digit adds the inverted multiple and a one at its own weight,
  // so every product is a sum of DIGITS + 1 operands without a negation.
  logic [SAMPLES_PER_BEAT-1:0][N_TAPS-1:0][PRODUCT_W-1:0] product_s2;

  function automatic product_t multiply(input digit_t [DIGITS-1:0] digits,
                                        input logic [X_W-1:0] sample);
    product_t multiple;
    product_t sum;
    product_t ones;
    sum  = '0;
    ones = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      if (digits[digit].one) begin
        multiple = PRODUCT_W'($signed(sample));
      end else if (digits[digit].two) begin
        multiple = PRODUCT_W'($signed(sample)) <<< 1;
      end else begin
        multiple = '0;
      end
      if (digits[digit].negative) begin
        multiple = ~multiple;
      end
      sum = sum + (multiple <<< (2 * digit));
      ones[2*digit] = digits[digit].negative;
    end
    return sum + ones;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int tap = 0; tap < N_TAPS; tap++) begin
          product_s2[sample][tap] <= multiply(digit_s1[tap], window_s1[HISTORY+sample-tap]);
        end
      end
    end
  end

  // Operand N_TAPS of each sample is the rounding constant and the operands
  // above it are zero, so every level of the tree halves its operands
  sum_t [SAMPLES_PER_BEAT-1:0][PADDED-1:0] leaves;

  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      for (int operand = 0; operand < PADDED; operand++) begin
        if (operand < N_TAPS) begin
          leaves[sample][operand] = SUM_W'($signed(product_s2[sample][operand]));
        end else if (operand == N_TAPS) begin
          leaves[sample][operand] = ROUNDING;
        end else begin
          leaves[sample][operand] = '0;
        end
      end
    end
  end

  // Stages 3 to LATENCY - 1: sum tree
  // Stage 3 takes the first two levels at once, as sums of four.
  for (genvar depth = 2; depth < LEVELS; depth++) begin : gen_tree
    localparam int WIDTH = PADDED >> depth;
    sum_t [SAMPLES_PER_BEAT-1:0][WIDTH-1:0] sum_q;

    if (depth == 2) begin : gen_leaves
      always_ff @(posedge clk) begin
        if (valid_q[depth]) begin
          for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
            for (int operand = 0; operand < WIDTH; operand++) begin
              sum_q[sample][operand] <= leaves[sample][4*operand] + leaves[sample][4*operand+1] +
                  leaves[sample][4*operand+2] + leaves[sample][4*operand+3];
            end
          end
        end
      end
    end else begin : gen_inner
      always_ff @(posedge clk) begin
        if (valid_q[depth]) begin
          for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
            for (int operand = 0; operand < WIDTH; operand++) begin
              sum_q[sample][operand] <= gen_tree[depth-1].sum_q[sample][2*operand] +
                  gen_tree[depth-1].sum_q[sample][2*operand+1];
            end
          end
        end
      end
    end
  end

  // Stage LATENCY: last add, shift and saturation
  sum_t [SAMPLES_PER_BEAT-1:0] total;
  sum_t [SAMPLES_PER_BEAT-1:0] shifted;
  logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] y_out;

  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      total[sample] = gen_tree[LEVELS-1].sum_q[sample][0] + gen_tree[LEVELS-1].sum_q[sample][1];
      shifted[sample] = total[sample] >>> FIR_SHIFT;
      if (shifted[sample] > Y_MAX) begin
        y_out[sample] = Y_MAX[OUT_W-1:0];
      end else if (shifted[sample] < Y_MIN) begin
        y_out[sample] = Y_MIN[OUT_W-1:0];
      end else begin
        y_out[sample] = shifted[sample][OUT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-1]) begin
      fir_units_y <= y_out;
    end
  end

  assign fir_units_valid = valid_q[LATENCY];
  assign fir_units_beat = beat_q[LATENCY];
  assign fir_ted_x = x_q[LATENCY];
  assign fir_out_coef = coef_q[LATENCY];

endmodule
