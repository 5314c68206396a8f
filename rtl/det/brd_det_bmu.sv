// Branch metrics of the 32 trellis branches for one bit position a cycle.
// We form the eight predictor outputs F(c) first, so the 24 multipliers are
// shared by the four branches of a set, and only then compare F(c) with the
// branch means. The bank bit travels down the pipeline with its samples and
// every stage reads the parameters of that bank. The pipeline never stalls.
module brd_det_bmu
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic                                             in_bank,
    input  logic            [             2:0][SAMPLE_W-1:0] in_samples,
    input  brd_det_params_t                                  params    [2],
    output logic                                             out_valid,
    output logic            [NUM_BRANCHES-1:0][    BM_W-1:0] out_bm
);

  // Largest distance whose squared metric still fits, plus one
  function automatic int distance_limit();
    longint root;
    longint trial;
    root = 0;
    for (int bit_index = 24; bit_index >= 0; bit_index--) begin
      trial = root | (longint'(1) << bit_index);
      if (((trial * trial) >> BM_SHIFT) <= longint'(BM_MAX)) root = trial;
    end
    return int'(root) + 1;
  endfunction

  localparam int DMAX = distance_limit();
  localparam int PROD_W = SAMPLE_W + COEF_W;
  localparam int FILTER_W = PROD_W + $clog2(NUM_TAPS);
  localparam int DIFF_W = ((FILTER_W > MEAN_W) ? FILTER_W : MEAN_W) + 1;
  localparam int DIST_W = $clog2(DMAX + 1);
  localparam int SQUARE_W = $clog2(((DMAX * DMAX) >> BM_SHIFT) + 1);
  localparam int METRIC_W = ((SQUARE_W > BIAS_W) ? SQUARE_W : BIAS_W) + 1;
  localparam int BRANCHES_PER_SET = NUM_BRANCHES / NUM_SETS;
  localparam logic [DIFF_W-1:0] DIST_LIMIT = DIFF_W'(DMAX);
  localparam logic [METRIC_W-1:0] METRIC_LIMIT = METRIC_W'(BM_MAX);

  // Stage valid and bank
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic bank_s1;
  logic bank_s2;
  logic bank_s3;
  logic bank_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      valid_s4  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      valid_s4  <= valid_s3;
      out_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s1 <= 1'b0;
      bank_s2 <= 1'b0;
      bank_s3 <= 1'b0;
      bank_s4 <= 1'b0;
    end else begin
      if (in_valid) bank_s1 <= in_bank;
      if (valid_s1) bank_s2 <= bank_s1;
      if (valid_s2) bank_s3 <= bank_s2;
      if (valid_s3) bank_s4 <= bank_s3;
    end
  end

  // Stage 1: tap products
  // Each product is split at the middle of the sample: the coefficient times
  // its low nibble (unsigned) and times its high nibble (signed). We do this
  // because a full product behind the bank select of its coefficient missed
  // the clock, and stage 2 has room for the three extra terms.
  localparam int NIBBLE_W = SAMPLE_W / 2;
  localparam int LOW_W = COEF_W + NIBBLE_W;
  localparam int HIGH_W = COEF_W + SAMPLE_W - NIBBLE_W;

  logic signed [NUM_SETS-1:0][NUM_TAPS-1:0][ LOW_W-1:0] low_s0;
  logic signed [NUM_SETS-1:0][NUM_TAPS-1:0][HIGH_W-1:0] high_s0;
  logic signed [NUM_SETS-1:0][NUM_TAPS-1:0][ LOW_W-1:0] low_s1;
  logic signed [NUM_SETS-1:0][NUM_TAPS-1:0][HIGH_W-1:0] high_s1;

  always_comb begin
    for (int c = 0; c < NUM_SETS; c++) begin
      for (int t = 0; t < NUM_TAPS; t++) begin
        low_s0[c][t] = LOW_W'($signed(params[in_bank].coef[c][t])) *
            LOW_W'($signed({1'b0, in_samples[t][NIBBLE_W-1:0]}));
        high_s0[c][t] = HIGH_W'($signed(params[in_bank].coef[c][t])) *
            HIGH_W'($signed(in_samples[t][SAMPLE_W-1:NIBBLE_W]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_s1  <= low_s0;
      high_s1 <= high_s0;
    end
  end

  // Stage 2: predictor output F
  logic signed [NUM_SETS-1:0][FILTER_W-1:0] filter_s1;
  logic signed [NUM_SETS-1:0][FILTER_W-1:0] filter_s2;

  always_comb begin
    for (int c = 0; c < NUM_SETS; c++) begin
      filter_s1[c] = '0;
      for (int t = 0; t < NUM_TAPS; t++) begin
        filter_s1[c] = filter_s1[c] + FILTER_W'($signed(low_s1[c][t])) +
            (FILTER_W'($signed(high_s1[c][t])) <<< NIBBLE_W);
      end
    end
  end

  // The means of the bank are selected here, a stage ahead of their use,
  // because the bank bit fans out to every bit of the 32 means.
  logic [NUM_BRANCHES-1:0][MEAN_W-1:0] mean_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      filter_s2 <= filter_s1;
      mean_s2   <= params[bank_s1].mean;
    end
  end

  // Stage 3: distance to the branch mean, limited to DMAX
  logic [NUM_BRANCHES-1:0][DIST_W-1:0] distance_s2;
  logic [NUM_BRANCHES-1:0][DIST_W-1:0] distance_s3;

  // Both differences are formed side by side so that the sign of one only
  // drives a mux, which keeps the stage to one adder delay.
  always_comb begin
    logic signed [DIFF_W-1:0] filter;
    logic signed [DIFF_W-1:0] mean;
    logic signed [DIFF_W-1:0] above;
    logic signed [DIFF_W-1:0] below;
    logic [DIFF_W-1:0] magnitude;
    for (int p = 0; p < NUM_BRANCHES; p++) begin
      filter = DIFF_W'($signed(filter_s2[p/BRANCHES_PER_SET]));
      mean = DIFF_W'($signed(mean_s2[p]));
      above = filter - mean;
      below = mean - filter;
      magnitude = above[DIFF_W-1] ? below : above;
      distance_s2[p] = (magnitude >= DIST_LIMIT) ? DIST_W'(DMAX) : DIST_W'(magnitude);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) distance_s3 <= distance_s2;
  end

  // Stage 4: square and shift
  logic [NUM_BRANCHES-1:0][SQUARE_W-1:0] square_s3;
  logic [NUM_BRANCHES-1:0][SQUARE_W-1:0] square_s4;

  always_comb begin
    logic [2*DIST_W-1:0] full;
    for (int p = 0; p < NUM_BRANCHES; p++) begin
      full = (2 * DIST_W)'(distance_s3[p]) * (2 * DIST_W)'(distance_s3[p]);
      square_s3[p] = SQUARE_W'(full >> BM_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) square_s4 <= square_s3;
  end

  // Stage 5: bias and saturation
  logic [NUM_BRANCHES-1:0][BM_W-1:0] metric_s4;

  always_comb begin
    logic [METRIC_W-1:0] sum;
    for (int p = 0; p < NUM_BRANCHES; p++) begin
      sum = METRIC_W'(square_s4[p]) + METRIC_W'(params[bank_s4].bias[p/BRANCHES_PER_SET]);
      metric_s4[p] = (sum > METRIC_LIMIT) ? BM_W'(BM_MAX) : BM_W'(sum);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) out_bm <= metric_s4;
  end

endmodule
