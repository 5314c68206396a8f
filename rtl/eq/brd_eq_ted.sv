// Decisions, ideal values and the Mueller-Mueller timing error of every
// formed beat. ACQ and SYNC beats use the preamble level with the sign of
// each sample. DATA beats use FDTS/DF of depth 2: the squared errors of all
// eight target values are formed per sample, each decision is reduced to a
// compare for each of the four past pairs, and a chain of eight selects per
// beat picks them, started from the mark's last bits. A beat waits for the
// next item of its read, because its last two decisions look at the first
// two samples of the next beat. Errors leave in beat order, one a beat.
module brd_eq_ted
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int OUT_W = 8,
    parameter int N_BITS = 36480,
    // Beats wait this many cycles before the decisions, so that the mark of
    // beat m_f has arrived when its chain runs. Stage 3b is one of them.
    parameter int MARK_WAIT = 4,
    localparam int X_W = ADC_W + 3
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_params_t [      READ_SLOTS-1:0]                    in_units_params,
    input  logic                                                     fir_units_valid,
    input  brd_eq_beat_t                                             fir_units_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SAMPLES_PER_BEAT-1:0][   OUT_W-1:0]      fir_units_y,
    input  logic           [SAMPLES_PER_BEAT-1:0][     X_W-1:0]      fir_ted_x,
    input  logic                                                     sync_units_valid,
    input  brd_eq_mark_t                                             sync_units_mark,
    output logic                                                     ted_nco_valid,
    output logic           [       READ_ID_W-1:0]                    ted_nco_read,
    output logic           [          BEAT_W-1:0]                    ted_nco_beat,
    output logic signed    [            TE_W-1:0]                    ted_nco_error,
    output logic                                                     ted_lms_valid,
    output logic           [        GLOBAL_W-1:0]                    ted_lms_global,
    output logic                                                     ted_lms_first,
    output logic                                                     ted_lms_update,
    output logic           [            MU_W-1:0]                    ted_lms_mu,
    output logic           [SAMPLES_PER_BEAT-1:0][           1:0]    ted_lms_sign,
    output logic           [SAMPLES_PER_BEAT-1:0][     X_W-1:0]      ted_lms_x
);

  localparam int TARGET_W = 8;
  localparam int IDEAL_W = TARGET_W + 2;
  localparam int PATHS = 8;
  localparam int IDEALS = PATHS + 2;
  localparam int IDEAL_PLUS = PATHS;
  localparam int IDEAL_MINUS = PATHS + 1;
  localparam int IDEAL_INDEX_W = $clog2(IDEALS);
  localparam int ERROR_W = ((OUT_W > IDEAL_W) ? OUT_W : IDEAL_W) + 1;
  localparam int SQUARE_W = 2 * ERROR_W - 1;
  localparam int METRIC_W = SQUARE_W + 1;
  localparam int PRODUCT_W = OUT_W + IDEAL_W;
  localparam int CARRIED = 3;
  localparam int BITS = CARRIED + SAMPLES_PER_BEAT;
  localparam int ROWS = SAMPLES_PER_BEAT + 1;
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int SIGN_POSITIVE = 0;
  localparam int SIGN_NEGATIVE = 1;

  typedef logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] samples_t;
  typedef logic signed [IDEAL_W-1:0] ideal_value_t;
  typedef ideal_value_t [IDEALS-1:0] ideal_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [METRIC_W-1:0] difference_t;
  typedef logic signed [METRIC_W:0] margin_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TE_W-1:0] error_sum_t;
  typedef logic [PATHS-1:0][SQUARE_W-1:0] squares_t;
  typedef logic [PATHS/2-1:0] nearer_t;

  // What a beat carries along the stages besides its metrics
  typedef struct packed {
    logic end_token;
    logic [READ_ID_W-1:0] read;
    logic [BEAT_W-1:0] beat;
    logic [GLOBAL_W-1:0] global_beat;
    logic first;
    logic acq;
    logic sync_window;
    samples_t y;
    logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] x;
  } item_t;

  // Registers of the read, taken when the beat passes stage 1
  typedef struct packed {
    ideal_t ideal;
    logic lms_en;
    logic [MU_W-1:0] lms_mu;
  } read_t;

  // Ideal values of each slot
  // Entry v holds TARGET0 a0 + TARGET1 a1 + TARGET2 a2 with the bits
  // {b0, b1, b2} = v, newest first. Entries 8 and 9 are the preamble levels.
  ideal_value_t [READ_SLOTS-1:0][3:0] ideal_partial_q;
  ideal_value_t [READ_SLOTS-1:0][1:0] ideal_newest_q;
  ideal_value_t [READ_SLOTS-1:0] ideal_middle_q;
  ideal_t [READ_SLOTS-1:0] ideal_q;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      for (int pair = 0; pair < 4; pair++) begin
        ideal_partial_q[slot][pair] <=
            (pair[1] ? IDEAL_W'(in_units_params[slot].target1) :
                       -IDEAL_W'(in_units_params[slot].target1)) +
            (pair[0] ? IDEAL_W'(in_units_params[slot].target2) :
                       -IDEAL_W'(in_units_params[slot].target2));
      end
      ideal_newest_q[slot][1] <= IDEAL_W'(in_units_params[slot].target0);
      ideal_newest_q[slot][0] <= -IDEAL_W'(in_units_params[slot].target0);
      ideal_middle_q[slot] <= IDEAL_W'(in_units_params[slot].target1);
      for (int path = 0; path < PATHS; path++) begin
        ideal_q[slot][path] <= ideal_newest_q[slot][path>>2] + ideal_partial_q[slot][path&3];
      end
      ideal_q[slot][IDEAL_PLUS]  <= ideal_middle_q[slot];
      ideal_q[slot][IDEAL_MINUS] <= -ideal_middle_q[slot];
    end
  end

  // Wait stages
  item_t fir_item;
  localparam int WAIT_STAGES = MARK_WAIT - 1;

  logic [WAIT_STAGES:0] wait_valid;
  item_t [WAIT_STAGES:0] wait_item;

  assign fir_item = '{
          end_token: fir_units_beat.end_token,
          read: fir_units_beat.read,
          beat: fir_units_beat.beat,
          global_beat: fir_units_beat.global_beat,
          first: fir_units_beat.first,
          acq: fir_units_beat.acq,
          sync_window: fir_units_beat.sync_window,
          y: fir_units_y,
          x: fir_ted_x
      };

  assign wait_valid[0] = fir_units_valid;
  assign wait_item[0]  = fir_item;

  for (genvar stage = 1; stage <= WAIT_STAGES; stage++) begin : gen_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_valid[stage] <= 1'b0;
      end else begin
        wait_valid[stage] <= wait_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (wait_valid[stage-1]) begin
        wait_item[stage] <= wait_item[stage-1];
      end
    end
  end

  logic in_valid;
  item_t in_item;

  assign in_valid = wait_valid[WAIT_STAGES];
  assign in_item  = wait_item[WAIT_STAGES];

  // Stage 1: errors against every target value
  logic valid_s1;
  item_t item_s1;
  read_t read_s1;
  error_t [SAMPLES_PER_BEAT-1:0][PATHS-1:0] error_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      item_s1 <= in_item;
      read_s1 <= '{
          ideal: ideal_q[in_item.read],
          lms_en: in_units_params[in_item.read].lms_en,
          lms_mu: in_units_params[in_item.read].lms_mu
      };
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int path = 0; path < PATHS; path++) begin
          error_s1[sample][path] <= ERROR_W'($signed(in_item.y[sample])) -
              ERROR_W'(ideal_q[in_item.read][path]);
        end
      end
    end
  end

  // Stage 2: squared errors
  // Stage 3 takes the lesser square of each pair of paths that differ in the
  // oldest bit. The lesser square has the lesser magnitude, so the pair is
  // compared here on the errors, beside the squares.
  logic valid_s2;
  item_t item_s2;
  read_t read_s2;
  squares_t [SAMPLES_PER_BEAT-1:0] square_s2;
  nearer_t [SAMPLES_PER_BEAT-1:0] nearer_s2;

  function automatic logic [ERROR_W-1:0] magnitude(input error_t error);
    return error[ERROR_W-1] ? -error : error;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      item_s2 <= item_s1;
      read_s2 <= read_s1;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int path = 0; path < PATHS; path++) begin
          square_s2[sample][path] <= SQUARE_W'(error_s1[sample][path] * error_s1[sample][path]);
        end
        for (int pair = 0; pair < PATHS / 2; pair++) begin
          nearer_s2[sample][pair] <= magnitude(error_s1[sample][pair]) <
              magnitude(error_s1[sample][PATHS/2+pair]);
        end
      end
    end
  end

  // Hold until the next item of the read
  // The item after a beat is the next beat of its read or the read's end
  // token, so the held beat leaves when anything reaches stage 2.
  logic hold_valid_q;
  item_t hold_item_q;
  read_t hold_read_q;
  squares_t [SAMPLES_PER_BEAT-1:0] hold_square_q;
  nearer_t [SAMPLES_PER_BEAT-1:0] hold_nearer_q;
  logic release_hold;
  logic release_next;

  assign release_hold = valid_s2 && hold_valid_q;
  assign release_next = !item_s2.end_token;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (valid_s2) begin
      hold_valid_q <= !item_s2.end_token;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && !item_s2.end_token) begin
      hold_item_q   <= item_s2;
      hold_read_q   <= read_s2;
      hold_square_q <= square_s2;
      hold_nearer_q <= nearer_s2;
    end
  end

  // Stage 3: best third bit, and the first bit's square difference
  // Sample j + 1 and j + 2 of the beat come from the next beat's first two
  // squares past the end of the beat.
  squares_t [SAMPLES_PER_BEAT+1:0] square_window;
  nearer_t [SAMPLES_PER_BEAT+1:0] nearer_window;
  logic valid_s3;
  item_t item_s3;
  read_t read_s3;
  logic has_next_s3;
  logic [SAMPLES_PER_BEAT-1:0][1:0][1:0][1:0][METRIC_W-1:0] partial_s3;
  difference_t [SAMPLES_PER_BEAT-1:0][1:0][1:0] first_difference_s3;

  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      square_window[sample] = hold_square_q[sample];
      nearer_window[sample] = hold_nearer_q[sample];
    end
    square_window[SAMPLES_PER_BEAT]   = square_s2[0];
    square_window[SAMPLES_PER_BEAT+1] = square_s2[1];
    nearer_window[SAMPLES_PER_BEAT]   = nearer_s2[0];
    nearer_window[SAMPLES_PER_BEAT+1] = nearer_s2[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= release_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (release_hold) begin
      item_s3 <= hold_item_q;
      read_s3 <= hold_read_q;
      has_next_s3 <= release_next;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int b0 = 0; b0 < 2; b0++) begin
          for (int b1 = 0; b1 < 2; b1++) begin
            for (int p1 = 0; p1 < 2; p1++) begin
              partial_s3[sample][b0][b1][p1] <=
                  METRIC_W'(square_window[sample+1][4*b1+2*b0+p1]) +
                  METRIC_W'(nearer_window[sample+2][2*b1+b0] ?
                                square_window[sample+2][2*b1+b0] :
                                square_window[sample+2][4+2*b1+b0]);
            end
          end
        end
        for (int p1 = 0; p1 < 2; p1++) begin
          for (int p2 = 0; p2 < 2; p2++) begin
            first_difference_s3[sample][p1][p2] <=
                METRIC_W'(square_window[sample][4+2*p1+p2]) -
                METRIC_W'(square_window[sample][2*p1+p2]);
          end
        end
      end
    end
  end

  // Stage 3b: lesser metric of each first bit, and the products of the rows
  // with the ideal values in two halves of the row. Row 0 is the last sample
  // of the beat that entered stage 4 before this one, and its products are
  // cleared after the multiply at the first beat of a read.
  localparam int LOW_BITS = OUT_W / 2;
  localparam int LOW_W = LOW_BITS + 1 + IDEAL_W;
  localparam int HIGH_W = OUT_W - LOW_BITS + IDEAL_W;

  typedef logic signed [LOW_W-1:0] low_product_t;
  typedef logic signed [HIGH_W-1:0] high_product_t;

  // The products of stage 4 take every sample and ideal value about a
  // hundred times, so they read copies of both, each copy feeding a share of
  // the products, to keep the fan-out of a flop low. The copies are kept,
  // because synthesis joins equal registers otherwise.
  localparam int VALUE_COPIES = IDEALS / 2;
  localparam int ROW_COPIES = 3;

  logic valid_s3b;
  item_t item_s3b;
  read_t read_s3b;
  (* keep *) samples_t [VALUE_COPIES-1:0] product_y_s3b;
  (* keep *) ideal_t [ROW_COPIES-1:0] product_ideal_s3b;
  logic has_next_s3b;
  logic [SAMPLES_PER_BEAT-1:0][1:0][1:0][METRIC_W-1:0] least_s3b;
  difference_t [SAMPLES_PER_BEAT-1:0][1:0][1:0] first_difference_s3b;

  function automatic logic [METRIC_W-1:0] least_metric(input logic [METRIC_W-1:0] left,
                                                       input logic [METRIC_W-1:0] right);
    return (right < left) ? right : left;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3b <= 1'b0;
    end else begin
      valid_s3b <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      item_s3b <= item_s3;
      read_s3b <= read_s3;
      for (int copy = 0; copy < VALUE_COPIES; copy++) begin
        product_y_s3b[copy] <= item_s3.y;
      end
      for (int copy = 0; copy < ROW_COPIES; copy++) begin
        product_ideal_s3b[copy] <= read_s3.ideal;
      end
      has_next_s3b <= has_next_s3;
      first_difference_s3b <= first_difference_s3;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int p1 = 0; p1 < 2; p1++) begin
          for (int b0 = 0; b0 < 2; b0++) begin
            least_s3b[sample][p1][b0] <= least_metric(partial_s3[sample][b0][0][p1],
                                                      partial_s3[sample][b0][1][p1]);
          end
        end
      end
    end
  end

  // Stage 4: best second bit, as the margin of a first bit of 0 over 1
  logic valid_s4;
  item_t item_s4;
  read_t read_s4;
  logic has_next_s4;
  margin_t [SAMPLES_PER_BEAT-1:0][1:0] later_difference_s4;
  difference_t [SAMPLES_PER_BEAT-1:0][1:0][1:0] first_difference_s4;
  low_product_t [ROWS-1:0][IDEALS-1:0] low_product_s4;
  high_product_t [ROWS-1:0][IDEALS-1:0] high_product_s4;
  logic [VALUE_COPIES-1:0][ROWS-1:0][OUT_W-1:0] rows;
  (* keep *) logic [VALUE_COPIES-1:0][OUT_W-1:0] entered_y_q;

  always_ff @(posedge clk) begin
    if (valid_s3b) begin
      for (int copy = 0; copy < VALUE_COPIES; copy++) begin
        entered_y_q[copy] <= product_y_s3b[copy][SAMPLES_PER_BEAT-1];
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < VALUE_COPIES; copy++) begin
      rows[copy][0] = entered_y_q[copy];
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        rows[copy][sample+1] = product_y_s3b[copy][sample];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3b;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3b) begin
      item_s4 <= item_s3b;
      read_s4 <= read_s3b;
      has_next_s4 <= has_next_s3b;
      first_difference_s4 <= first_difference_s3b;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int p1 = 0; p1 < 2; p1++) begin
          later_difference_s4[sample][p1] <= (METRIC_W + 1)'(least_s3b[sample][p1][0]) -
              (METRIC_W + 1)'(least_s3b[sample][p1][1]);
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        for (int value = 0; value < IDEALS; value++) begin
          logic signed [LOW_BITS:0] low_row;
          logic signed [OUT_W-LOW_BITS-1:0] high_row;
          ideal_value_t ideal;
          low_row = $signed({1'b0, rows[value/2][row][LOW_BITS-1:0]});
          high_row = $signed(rows[value/2][row][OUT_W-1:LOW_BITS]);
          ideal = product_ideal_s3b[row*ROW_COPIES/ROWS][value];
          if (row == 0 && item_s3b.first) begin
            low_product_s4[row][value]  <= '0;
            high_product_s4[row][value] <= '0;
          end else begin
            low_product_s4[row][value]  <= LOW_W'(low_row * ideal);
            high_product_s4[row][value] <= HIGH_W'(high_row * ideal);
          end
        end
      end
    end
  end

  // Mark of each slot
  // Positions -3 to 7 of beat m_f up to the offset are forced: the last
  // three mark bits at o - 2 to o, and zeros before them, which no
  // decision or ideal value after the mark reads.
  logic [READ_SLOTS-1:0] mark_found_q;
  logic [READ_SLOTS-1:0][BEAT_W-1:0] mark_beat_q;
  logic [READ_SLOTS-1:0][BEAT_W-1:0] mark_last_q;
  logic [READ_SLOTS-1:0] mark_full_last_q;
  logic [READ_SLOTS-1:0][BITS-1:0] mark_force_q;
  logic [READ_SLOTS-1:0][BITS-1:0] mark_value_q;
  logic [2:0] mark_bits;
  logic [BITS-1:0] mark_force;
  logic [BITS-1:0] mark_value;
  logic mark_set;
  logic mark_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  brd_eq_params_t mark_params;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mark_set = sync_units_valid && sync_units_mark.found;
  assign mark_params = in_units_params[sync_units_mark.read];

  always_comb begin
    for (int back = 0; back < 3; back++) begin
      mark_bits[back] = mark_params.sync_pattern[5'(mark_params.sm_len-6'(back+1))];
    end
    for (int index = 0; index < BITS; index++) begin
      int position;
      int back;
      position = index - CARRIED;
      back = int'(sync_units_mark.offset) - position;
      mark_force[index] = back >= 0;
      case (back)
        0: mark_value[index] = mark_bits[0];
        1: mark_value[index] = mark_bits[1];
        2: mark_value[index] = mark_bits[2];
        default: mark_value[index] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_found_q <= '0;
    end else begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        if (mark_set && sync_units_mark.read == READ_ID_W'(slot)) begin
          mark_found_q[slot] <= 1'b1;
        end else if (mark_clear && item_s4.read == READ_ID_W'(slot)) begin
          mark_found_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mark_set) begin
      mark_beat_q[sync_units_mark.read] <= sync_units_mark.beat;
      mark_last_q[sync_units_mark.read] <= sync_units_mark.beat + BEAT_W'(SECTOR_BEATS);
      mark_full_last_q[sync_units_mark.read] <= sync_units_mark.offset == 3'd7;
      mark_force_q[sync_units_mark.read] <= mark_force;
      mark_value_q[sync_units_mark.read] <= mark_value;
    end
  end

  // Mark state of the beat entering stage 4
  // The slot's mark registers are taken as they will be after this edge, with
  // a mark or clear of this cycle bypassed, so that the beat's modes and
  // forced bits reach stage 5 from flops and the chain starts at once.
  logic after_mark_s4;
  logic data_s4;
  logic all_data_s4;
  logic [BITS-1:0] forced_s4;
  logic [BITS-1:0] forced_value_s4;

  always_ff @(posedge clk) begin
    if (valid_s3b) begin
      logic hit;
      logic found;
      logic [BEAT_W-1:0] beat;
      logic [BEAT_W-1:0] last;
      logic full_last;
      logic [BITS-1:0] force_bits;
      logic [BITS-1:0] value_bits;
      logic at_mark;
      hit = mark_set && sync_units_mark.read == item_s3b.read;
      found = hit || (mark_found_q[item_s3b.read] &&
                      !(mark_clear && item_s4.read == item_s3b.read));
      beat = hit ? sync_units_mark.beat : mark_beat_q[item_s3b.read];
      last = hit ? sync_units_mark.beat + BEAT_W'(SECTOR_BEATS) : mark_last_q[item_s3b.read];
      full_last = hit ? sync_units_mark.offset == 3'd7 : mark_full_last_q[item_s3b.read];
      force_bits = hit ? mark_force : mark_force_q[item_s3b.read];
      value_bits = hit ? mark_value : mark_value_q[item_s3b.read];
      at_mark = found && item_s3b.beat == beat;
      after_mark_s4 <= found && item_s3b.beat > beat;
      data_s4 <= found && item_s3b.beat > beat && item_s3b.beat <= last;
      all_data_s4 <= item_s3b.beat < last || (item_s3b.beat == last && full_last);
      forced_s4 <= at_mark ? force_bits : '0;
      forced_value_s4 <= value_bits;
    end
  end

  // Stage 5: modes and the decision chain
  logic after_mark;
  logic data;
  logic preamble;
  logic all_data;
  logic [CARRIED-1:0] carried_q;
  logic [BITS-1:0] bits;
  logic [SAMPLES_PER_BEAT-1:0][1:0][1:0] decide;
  logic [SAMPLES_PER_BEAT+1:0] positive;
  logic [1:0][OUT_W-1:0] previous_y_q;
  logic regular;

  assign after_mark = after_mark_s4;
  assign data = data_s4;
  assign preamble = !after_mark && (item_s4.acq || item_s4.sync_window);
  assign all_data = all_data_s4;
  assign mark_clear = valid_s4 && !has_next_s4;

  always_comb begin
    positive[0] = item_s4.first || !previous_y_q[0][OUT_W-1];
    positive[1] = item_s4.first || !previous_y_q[1][OUT_W-1];
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      positive[sample+2] = !item_s4.y[sample][OUT_W-1];
    end
    regular = 1'b1;
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      regular &= positive[sample+2] != positive[sample];
    end
  end

  // The chain is the one recurrence of the unit: eight 4:1 selects, each
  // steered by the two decisions before it
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      for (int p1 = 0; p1 < 2; p1++) begin
        for (int p2 = 0; p2 < 2; p2++) begin
          decide[sample][p1][p2] = (METRIC_W + 1)'(first_difference_s4[sample][p1][p2]) <
              later_difference_s4[sample][p1];
        end
      end
    end
    for (int index = 0; index < CARRIED; index++) begin
      bits[index] = forced_s4[index] ? forced_value_s4[index] : carried_q[index];
    end
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      if (forced_s4[CARRIED+sample]) begin
        bits[CARRIED+sample] = forced_value_s4[CARRIED+sample];
      end else begin
        bits[CARRIED+sample] = decide[sample][bits[CARRIED+sample-1]][bits[CARRIED+sample-2]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carried_q <= bits[BITS-1-:CARRIED];
      previous_y_q <= {item_s4.y[SAMPLES_PER_BEAT-1], item_s4.y[SAMPLES_PER_BEAT-2]};
    end
  end

  // The stage keeps whole records, and synthesis drops the fields that no
  // later stage reads
  logic valid_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t item_s5;
  read_t read_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BITS-1:0] bits_s5;
  logic [SAMPLES_PER_BEAT+1:0] positive_s5;
  logic data_s5;
  logic error_s5;
  logic update_s5;
  product_t [ROWS-1:0][IDEALS-1:0] product_s5;
  logic [SAMPLES_PER_BEAT-1:0][PATHS-1:0][1:0] sign_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      item_s5 <= item_s4;
      read_s5 <= read_s4;
      bits_s5 <= bits;
      positive_s5 <= positive;
      data_s5 <= data;
      error_s5 <= (data && has_next_s4) || (preamble && regular);
      update_s5 <= data && has_next_s4 && all_data && read_s4.lms_en;
      for (int row = 0; row < ROWS; row++) begin
        for (int value = 0; value < IDEALS; value++) begin
          product_s5[row][value] <= (PRODUCT_W'(high_product_s4[row][value]) <<< LOW_BITS) +
              PRODUCT_W'(low_product_s4[row][value]);
        end
      end
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        for (int path = 0; path < PATHS; path++) begin
          sign_s5[sample][path][SIGN_POSITIVE] <=
              IDEAL_W'($signed(item_s4.y[sample])) > read_s4.ideal[path];
          sign_s5[sample][path][SIGN_NEGATIVE] <=
              IDEAL_W'($signed(item_s4.y[sample])) < read_s4.ideal[path];
        end
      end
    end
  end

  // Stage 6: the two products of the error term of each sample
  // The difference is left to stage 7, which adds it into the first sums.
  logic [ROWS-1:0][IDEAL_INDEX_W-1:0] ideal_index;
  product_t [SAMPLES_PER_BEAT-1:0] minuend;
  product_t [SAMPLES_PER_BEAT-1:0] subtrahend;
  logic valid_s6;
  logic [READ_ID_W-1:0] read_s6;
  logic [BEAT_W-1:0] beat_s6;
  product_t [SAMPLES_PER_BEAT-1:0] minuend_s6;
  product_t [SAMPLES_PER_BEAT-1:0] subtrahend_s6;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      if (data_s5) begin
        ideal_index[row] = IDEAL_INDEX_W'({bits_s5[row+2], bits_s5[row+1], bits_s5[row]});
      end else begin
        ideal_index[row] = positive_s5[row+1] ? IDEAL_INDEX_W'(IDEAL_PLUS) :
            IDEAL_INDEX_W'(IDEAL_MINUS);
      end
    end
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      minuend[sample] = product_s5[sample][ideal_index[sample+1]];
      subtrahend[sample] = product_s5[sample+1][ideal_index[sample]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      read_s6 <= item_s5.read;
      beat_s6 <= item_s5.beat;
      minuend_s6 <= error_s5 ? minuend : '0;
      subtrahend_s6 <= error_s5 ? subtrahend : '0;
    end
  end

  // Hand-over to the LMS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_lms_valid <= 1'b0;
    end else begin
      ted_lms_valid <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      ted_lms_global <= item_s5.global_beat;
      ted_lms_first <= item_s5.first;
      ted_lms_update <= update_s5;
      ted_lms_mu <= read_s5.lms_mu;
      ted_lms_x <= item_s5.x;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        ted_lms_sign[sample] <= sign_s5[sample][ideal_index[sample+1][2:0]];
      end
    end
  end

  // Stages 7 to 9: sum of the terms
  logic valid_s7;
  logic valid_s8;
  logic [READ_ID_W-1:0] read_s7;
  logic [READ_ID_W-1:0] read_s8;
  logic [BEAT_W-1:0] beat_s7;
  logic [BEAT_W-1:0] beat_s8;
  error_sum_t [3:0] sum_s7;
  error_sum_t [1:0] sum_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      ted_nco_valid <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      ted_nco_valid <= valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      read_s7 <= read_s6;
      beat_s7 <= beat_s6;
      for (int part = 0; part < 4; part++) begin
        sum_s7[part] <= TE_W'(minuend_s6[2*part]) - TE_W'(subtrahend_s6[2*part]) +
            TE_W'(minuend_s6[2*part+1]) - TE_W'(subtrahend_s6[2*part+1]);
      end
    end
    if (valid_s7) begin
      read_s8 <= read_s7;
      beat_s8 <= beat_s7;
      for (int part = 0; part < 2; part++) begin
        sum_s8[part] <= sum_s7[2*part] + sum_s7[2*part+1];
      end
    end
    if (valid_s8) begin
      ted_nco_read  <= read_s8;
      ted_nco_beat  <= beat_s8;
      ted_nco_error <= sum_s8[0] + sum_s8[1];
    end
  end

endmodule
