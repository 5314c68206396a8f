// Mark search. A window of the last five beats of the read feeds eight
// correlators, one for each offset of the newest beat, with the mark's
// weights of -2 to 2. We add the products of a negative weight inverted
// rather than negated, and take the count of negative weights off the
// threshold instead, so a product is only a select. The first SYNC beat with
// a hit, at its least offset, is the read's mark, and a read gets a miss when
// its last SYNC beat or its end token passes without one.
module brd_eq_sync
  import brd_eq_pkg::*;
#(
    parameter int OUT_W = 8
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_params_t [      READ_SLOTS-1:0]               in_units_params,
    input  logic                                                fir_units_valid,
    input  brd_eq_beat_t                                        fir_units_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SAMPLES_PER_BEAT-1:0][   OUT_W-1:0] fir_units_y,
    output logic                                                sync_units_valid,
    output brd_eq_mark_t                                        sync_units_mark
);

  localparam int OFFSETS = SAMPLES_PER_BEAT;
  localparam int OFFSET_W = $clog2(OFFSETS);
  localparam int HISTORY_BEATS = 4;
  localparam int WINDOW = (HISTORY_BEATS + 1) * SAMPLES_PER_BEAT;
  localparam int WEIGHT_LEVELS = $clog2(SM_LEN_MAX);
  localparam int PROD_W = OUT_W + 1;
  localparam int CORR_W = OUT_W + 2 + WEIGHT_LEVELS;
  localparam int NEG_COUNT_W = $clog2(SM_LEN_MAX + 1);
  localparam int TREE_LEVELS = WEIGHT_LEVELS;
  localparam int LIMIT_W = THRESH_W + 2;
  localparam int COMPARE_W = (CORR_W > LIMIT_W) ? CORR_W : LIMIT_W;
  localparam int LENGTH_W = $clog2(SM_LEN_MAX + 1);

  if (SM_LEN_MAX > HISTORY_BEATS * SAMPLES_PER_BEAT) begin : gen_history
    $error("the sample window is shorter than the longest mark");
  end
  if (TREE_LEVELS != 5) begin : gen_levels
    $error("the stages beside the tree assume a mark of at most 32 bits");
  end

  // One weight, -2 to 2, as sign and magnitude
  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } weight_t;

  typedef struct packed {
    logic end_token;
    logic sync_window;
    logic first;
    logic [READ_ID_W-1:0] read;
    logic [BEAT_W-1:0] beat;
  } control_t;

  // Weights of a read, newest sample first
  // w(l) = P(l) + 2 P(l - 1) + P(l - 2) - 2 with P(-1) = P(-2) = 0, and
  // sample y(k_end - q) takes w(SM_LEN - 1 - q). Every slot forms its own
  // weights, and the beat's read selects among them, so the shift by SM_LEN
  // does not wait for the read.
  /* verilator lint_off UNUSEDSIGNAL */
  brd_eq_params_t beat_params;
  /* verilator lint_on UNUSEDSIGNAL */
  weight_t [READ_SLOTS-1:0][SM_LEN_MAX-1:0] slot_weights;
  weight_t [SM_LEN_MAX-1:0] beat_weights;

  assign beat_params = in_units_params[fir_units_beat.read];

  always_comb begin
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      logic [SM_LEN_MAX+1:0] padded_pattern;
      weight_t [SM_LEN_MAX-1:0] reversed_weights;
      logic [LENGTH_W-1:0] unused_length;
      padded_pattern = {in_units_params[slot].sync_pattern, 2'b00};
      unused_length = LENGTH_W'(SM_LEN_MAX) - LENGTH_W'(in_units_params[slot].sm_len);
      for (int l = 0; l < SM_LEN_MAX; l++) begin
        logic [2:0] level;
        level = 3'(padded_pattern[l+2]) + {1'b0, padded_pattern[l+1], 1'b0} +
            3'(padded_pattern[l]);
        reversed_weights[SM_LEN_MAX-1-l].negative = level < 3'd2;
        reversed_weights[SM_LEN_MAX-1-l].twice = level == 3'd0 || level == 3'd4;
        reversed_weights[SM_LEN_MAX-1-l].once = level == 3'd1 || level == 3'd3;
      end
      slot_weights[slot] = reversed_weights >> ($bits(weight_t) * 32'(unused_length));
    end
  end

  assign beat_weights = slot_weights[fir_units_beat.read];

  // Sample window, oldest beat at the bottom
  // The window is written by every beat of the read, and a first beat clears
  // the four older beats, because y(k) = 0 for k < 0.
  logic beat_valid;
  logic [WINDOW-1:0][OUT_W-1:0] window;

  assign beat_valid = fir_units_valid && !fir_units_beat.end_token;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      window <= fir_units_beat.first ? {fir_units_y, ((WINDOW - SAMPLES_PER_BEAT) * OUT_W)'('0)} :
          {fir_units_y, window[WINDOW-1:SAMPLES_PER_BEAT]};
    end
  end

  // Stage 1, weights and the limits of the read
  logic search;
  logic valid_s1;
  control_t control_s1;
  weight_t [SM_LEN_MAX-1:0] weights_s1;
  logic [THRESH_W-1:0] thresh_s1;
  logic [BEAT_W-1:0] sync_start_part_s1;
  logic [BEAT_W-1:0] sync_mode_part_s1;
  logic [MODE_BEATS_W-1:0] sync_span_s1;

  assign search = fir_units_valid && (fir_units_beat.end_token || fir_units_beat.sync_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= search;
    end
  end

  always_ff @(posedge clk) begin
    if (search) begin
      control_s1.end_token <= fir_units_beat.end_token;
      control_s1.sync_window <= fir_units_beat.sync_window;
      control_s1.first <= fir_units_beat.first;
      control_s1.read <= fir_units_beat.read;
      control_s1.beat <= fir_units_beat.beat;
      weights_s1 <= beat_weights;
      thresh_s1 <= beat_params.sync_thresh;
      sync_start_part_s1 <= BEAT_W'(beat_params.zps_start) +
          (BEAT_W'(2) << beat_params.zps_gap_log2);
      sync_mode_part_s1 <= BEAT_W'(beat_params.acq_beats) + BEAT_W'(beat_params.zps_beats >> 1);
      sync_span_s1 <= beat_params.sync_beats - 1'b1;
    end
  end

  // Stage 2, products and the first level of the tree
  logic valid_s2;
  control_t control_s2;
  logic [NEG_COUNT_W-1:0] negative_count_s2;
  logic [THRESH_W-1:0] thresh_s2;
  logic [BEAT_W-1:0] sync_start_s2;
  logic [MODE_BEATS_W-1:0] sync_span_s2;
  logic signed [PROD_W-1:0] product[OFFSETS][SM_LEN_MAX];
  logic [SM_LEN_MAX-1:0] negative_weights;
  logic signed [CORR_W-1:0] pair_sum_s2[OFFSETS][SM_LEN_MAX/2];

  always_comb begin
    for (int q = 0; q < SM_LEN_MAX; q++) begin
      negative_weights[q] = weights_s1[q].negative;
    end
  end

  always_comb begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      for (int q = 0; q < SM_LEN_MAX; q++) begin
        logic signed [PROD_W-1:0] sample;
        logic signed [PROD_W-1:0] scaled;
        sample = PROD_W'(signed'(window[WINDOW-SAMPLES_PER_BEAT+offset-q]));
        scaled = weights_s1[q].twice ? sample <<< 1 : (weights_s1[q].once ? sample : '0);
        product[offset][q] = weights_s1[q].negative ? ~scaled : scaled;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      control_s2 <= control_s1;
      negative_count_s2 <= NEG_COUNT_W'($countones(negative_weights));
      thresh_s2 <= thresh_s1;
      sync_start_s2 <= sync_start_part_s1 + sync_mode_part_s1;
      sync_span_s2 <= sync_span_s1;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        for (int pair = 0; pair < SM_LEN_MAX / 2; pair++) begin
          pair_sum_s2[offset][pair] <= CORR_W'(product[offset][2*pair]) +
              CORR_W'(product[offset][2*pair+1]);
        end
      end
    end
  end

  // Stages 3 to 6, the rest of the tree
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic [TREE_LEVELS-1:0] valid_level;

  assign valid_level = {valid_s6, valid_s5, valid_s4, valid_s3, valid_s2};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  for (genvar level = 1; level < TREE_LEVELS; level++) begin : gen_level
    localparam int NODES = SM_LEN_MAX >> (level + 1);

    logic signed [CORR_W-1:0] sums[OFFSETS][NODES];
    logic signed [CORR_W-1:0] terms[OFFSETS][2*NODES];

    if (level == 1) begin : gen_pairs
      assign terms = pair_sum_s2;
    end else begin : gen_sums
      assign terms = gen_level[level-1].sums;
    end

    always_ff @(posedge clk) begin
      if (valid_level[level-1]) begin
        for (int offset = 0; offset < OFFSETS; offset++) begin
          for (int node = 0; node < NODES; node++) begin
            sums[offset][node] <= terms[offset][2*node] + terms[offset][2*node+1];
          end
        end
      end
    end
  end

  // Limits beside the tree
  // The inverted products each read one below their value, so the threshold
  // drops by the count of negative weights.
  control_t control_s3;
  control_t control_s4;
  control_t control_s5;
  control_t control_s6;
  logic signed [LIMIT_W-1:0] limit_s3;
  logic signed [LIMIT_W-1:0] limit_s4;
  logic signed [LIMIT_W-1:0] limit_s5;
  logic signed [LIMIT_W-1:0] limit_s6;
  logic [BEAT_W-1:0] sync_last_s3;
  logic sync_end_s4;
  logic sync_end_s5;
  logic sync_end_s6;

  always_ff @(posedge clk) begin
    if (valid_level[0]) begin
      control_s3 <= control_s2;
      limit_s3 <= LIMIT_W'(thresh_s2) - LIMIT_W'(negative_count_s2);
      sync_last_s3 <= sync_start_s2 + BEAT_W'(sync_span_s2);
    end
    if (valid_level[1]) begin
      control_s4 <= control_s3;
      limit_s4 <= limit_s3;
      sync_end_s4 <= control_s3.beat == sync_last_s3;
    end
    if (valid_level[2]) begin
      control_s5 <= control_s4;
      limit_s5 <= limit_s4;
      sync_end_s5 <= sync_end_s4;
    end
    if (valid_level[3]) begin
      control_s6 <= control_s5;
      limit_s6 <= limit_s5;
      sync_end_s6 <= sync_end_s5;
    end
  end

  // Stage 7, threshold
  logic valid_s7;
  control_t control_s7;
  logic sync_end_s7;
  logic [OFFSETS-1:0] hit_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_level[TREE_LEVELS-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_level[TREE_LEVELS-1]) begin
      control_s7  <= control_s6;
      sync_end_s7 <= sync_end_s6;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        hit_s7[offset] <= COMPARE_W'(gen_level[TREE_LEVELS-1].sums[offset][0]) >=
            COMPARE_W'(limit_s6);
      end
    end
  end

  // Outcome, one a read
  logic decided;
  logic open_search;
  logic found;
  logic missed;
  logic [OFFSET_W-1:0] hit_offset;

  always_comb begin
    hit_offset = '0;
    for (int offset = OFFSETS - 1; offset >= 0; offset--) begin
      if (hit_s7[offset]) hit_offset = OFFSET_W'(offset);
    end
  end

  assign open_search = valid_s7 && !(decided && !control_s7.first);
  assign found = open_search && !control_s7.end_token && control_s7.sync_window && hit_s7 != '0;
  assign missed = open_search && (control_s7.end_token ||
      (control_s7.sync_window && hit_s7 == '0 && sync_end_s7));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= 1'b0;
    end else if (valid_s7) begin
      decided <= !control_s7.end_token && (found || missed || (decided && !control_s7.first));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_units_valid <= 1'b0;
    end else begin
      sync_units_valid <= found || missed;
    end
  end

  always_ff @(posedge clk) begin
    if (found || missed) begin
      sync_units_mark.read   <= control_s7.read;
      sync_units_mark.found  <= found;
      sync_units_mark.beat   <= control_s7.beat;
      sync_units_mark.offset <= found ? hit_offset : '0;
    end
  end

endmodule
