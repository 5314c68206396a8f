// Working syndrome of the running attempt and its count of nonzero checks.
// Every retired group column carries P hard-decision changes, and each one
// reaches a check in every layer. For one layer the P checks are consecutive
// rows mod Z, so the array of each layer is banked by row mod P and the lanes
// are rotated onto the banks, giving 3P independent updates a cycle.
module brd_term_work
  import brd_pkg::*;
  import brd_code_pkg::*;
  import brd_gf_pkg::*;
#(
    localparam int CHECK_COUNT_W = $clog2(M + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  vnu_hd_valid,
    // Only the position of the retired column is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_cmd_t                            vnu_hd_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gf_t        [            P-1:0]        vnu_hd_old,
    input  gf_t        [            P-1:0]        vnu_hd_new,
    input  logic                                  copy_valid,
    input  gf_t        [      NB_ROWS-1:0][Z-1:0] copy_syndrome,
    input  logic       [CHECK_COUNT_W-1:0]        copy_count,
    output logic       [CHECK_COUNT_W-1:0]        work_count,
    output logic                                  work_busy
);

  localparam int EXP_LAT = 5;
  localparam int WORD_STAGE = 2;
  localparam int EXP_STAGE = WORD_STAGE + EXP_LAT;
  localparam int INDEX_W = LAYER_W + COL_W;
  localparam int ENTRIES = 2 ** INDEX_W;
  localparam int TABLE_COLS = 2 ** COL_W;
  localparam int WIDE_W = GROUP_W + 2;
  localparam int LAYER_SUM_W = $clog2(P + 1) + 1;
  localparam int TOTAL_SUM_W = $clog2(NB_ROWS * P + 1) + 1;

  if ((P & (P - 1)) != 0) begin : gen_bad_lanes
    $error("brd_term_work: P must be a power of two");
  end

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [CHECK_COUNT_W-1:0] count_t;
  typedef logic signed [LAYER_SUM_W-1:0] layer_sum_t;
  typedef logic signed [TOTAL_SUM_W-1:0] total_sum_t;

  // Placement of a retired window in every layer. The symbols of window
  // (i, g, j) are rows P * (g + step) + rotate + k of layer t, mod Z.
  typedef struct packed {
    group_t step;
    lane_t  rotate;
  } place_t;

  typedef place_t [NB_ROWS-1:0] places_t;
  typedef places_t [ENTRIES-1:0] place_table_t;

  function automatic place_table_t make_place_table();
    place_table_t table_value;
    int layer;
    int column;
    int distance;
    for (int index = 0; index < ENTRIES; index++) begin
      table_value[index] = '0;
      layer = index >> COL_W;
      column = index % TABLE_COLS;
      if (layer < NB_ROWS && column < NB_COLS) begin
        for (int target = 0; target < NB_ROWS; target++) begin
          distance = (int'(code_shift(layer_t'(layer), col_t'(column))) + Z -
                      int'(code_shift(layer_t'(target), col_t'(column)))) % Z;
          table_value[index][target].step = group_t'(distance / P);
          table_value[index][target].rotate = lane_t'(distance % P);
        end
      end
    end
    return table_value;
  endfunction

  // Coefficient exponents of a column: base a and step b of every layer, and
  // b * bank mod 15 for the banks
  typedef struct packed {
    logic [3:0] exp_a;
    logic [3:0] exp_b;
  } coef_t;

  typedef coef_t [NB_ROWS-1:0] coefs_t;
  typedef coefs_t [TABLE_COLS-1:0] coef_table_t;
  typedef logic [NB_ROWS-1:0][P-1:0][3:0] bank_exps_t;
  typedef bank_exps_t [TABLE_COLS-1:0] bank_exp_table_t;

  function automatic coef_table_t make_coef_table();
    coef_table_t table_value;
    for (int column = 0; column < TABLE_COLS; column++) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        table_value[column][layer] = '0;
        if (column < NB_COLS) begin
          table_value[column][layer].exp_a = 4'(CODE_EXP_A[layer][column]);
          table_value[column][layer].exp_b = 4'(CODE_EXP_B[layer][column]);
        end
      end
    end
    return table_value;
  endfunction

  function automatic bank_exp_table_t make_bank_exp_table();
    bank_exp_table_t table_value;
    for (int column = 0; column < TABLE_COLS; column++) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int bank = 0; bank < P; bank++) begin
          table_value[column][layer][bank] = '0;
          if (column < NB_COLS) begin
            table_value[column][layer][bank] = 4'((CODE_EXP_B[layer][column] * bank) % 15);
          end
        end
      end
    end
    return table_value;
  endfunction

  localparam place_table_t PLACE_TABLE = make_place_table();
  localparam coef_table_t COEF_TABLE = make_coef_table();
  localparam bank_exp_table_t BANK_EXP_TABLE = make_bank_exp_table();

  // Powers of alpha for all 16 exponent codes, alpha^15 = 1
  typedef gf_t [15:0] power_table_t;

  function automatic power_table_t make_power_table();
    power_table_t table_value;
    for (int exponent = 0; exponent < 16; exponent++) begin
      table_value[exponent] = GF_EXP[exponent%15];
    end
    return table_value;
  endfunction

  localparam power_table_t ALPHA_POWER = make_power_table();

  // Working array, word w of bank b in layer t holds row P * w + b
  gf_t [NB_ROWS-1:0][GROUPS-1:0][P-1:0] work_array;

  // Stage 1, input and placement lookup
  logic valid_s1;
  group_t group_s1;
  col_t column_s1;
  gf_t [P-1:0] change_s1;
  places_t places_s1;
  coefs_t coefs_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= vnu_hd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vnu_hd_valid) begin
      group_s1  <= vnu_hd_ctx.group;
      column_s1 <= vnu_hd_ctx.column;
      change_s1 <= vnu_hd_old ^ vnu_hd_new;
      places_s1 <= PLACE_TABLE[{vnu_hd_ctx.layer, vnu_hd_ctx.column}];
      coefs_s1  <= COEF_TABLE[vnu_hd_ctx.column];
    end
  end

  // Stage 2, words of the window in every layer, before and after the wrap
  group_t [NB_ROWS-1:0] word_low_s1;
  group_t [NB_ROWS-1:0] word_high_s1;

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      wide_t low;
      wide_t high;
      wide_t low_wrapped;
      wide_t high_wrapped;
      low = wide_t'(group_s1) + wide_t'(places_s1[layer].step);
      high = wide_t'(group_s1) + wide_t'(places_s1[layer].step) + wide_t'(1);
      low_wrapped = wide_t'(group_s1) + wide_t'(places_s1[layer].step) - wide_t'(GROUPS);
      high_wrapped = wide_t'(group_s1) + wide_t'(places_s1[layer].step) + wide_t'(1) -
          wide_t'(GROUPS);
      word_low_s1[layer] = group_t'(low_wrapped[WIDE_W-1] ? low : low_wrapped);
      word_high_s1[layer] = group_t'(high_wrapped[WIDE_W-1] ? high : high_wrapped);
    end
  end

  localparam int BANK_STAGE = EXP_STAGE + 1;
  localparam int VALUE_STAGE = EXP_STAGE + 2;

  logic [VALUE_STAGE:WORD_STAGE] valid_pipe;
  col_t column_pipe[WORD_STAGE:EXP_STAGE-1];
  gf_t [P-1:0] change_pipe[WORD_STAGE:EXP_STAGE];
  lane_t [NB_ROWS-1:0] rotate_pipe[WORD_STAGE:EXP_STAGE];
  group_t [NB_ROWS-1:0] word_low_pipe[WORD_STAGE:EXP_STAGE];
  group_t [NB_ROWS-1:0] word_high_pipe[WORD_STAGE:EXP_STAGE];
  coefs_t coefs_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe[WORD_STAGE] <= valid_s1;
      for (int stage = WORD_STAGE + 1; stage <= VALUE_STAGE; stage++) begin
        valid_pipe[stage] <= valid_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      column_pipe[WORD_STAGE] <= column_s1;
      change_pipe[WORD_STAGE] <= change_s1;
      coefs_s2 <= coefs_s1;
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        rotate_pipe[WORD_STAGE][layer] <= places_s1[layer].rotate;
      end
      word_low_pipe[WORD_STAGE]  <= word_low_s1;
      word_high_pipe[WORD_STAGE] <= word_high_s1;
    end
    for (int stage = WORD_STAGE + 1; stage <= EXP_STAGE; stage++) begin
      if (valid_pipe[stage-1]) begin
        if (stage < EXP_STAGE) column_pipe[stage] <= column_pipe[stage-1];
        change_pipe[stage] <= change_pipe[stage-1];
        rotate_pipe[stage] <= rotate_pipe[stage-1];
        word_low_pipe[stage] <= word_low_pipe[stage-1];
        word_high_pipe[stage] <= word_high_pipe[stage-1];
      end
    end
  end

  // Stages 3 to 7, exponents of the first row of both words. Bank b adds
  // b * step to them.
  logic [NB_ROWS-1:0][3:0] exp_low_s7;
  logic [NB_ROWS-1:0][3:0] exp_high_s7;
  bank_exps_t bank_exps_s7;

  for (genvar layer = 0; layer < NB_ROWS; layer++) begin : gen_layer
    brd_term_exponent u_exponent_low (
        .clk        (clk),
        .stage_en   (valid_pipe[EXP_STAGE-1:WORD_STAGE]),
        .row_s0     (row_t'(word_low_pipe[WORD_STAGE][layer]) * row_t'(P)),
        .exp_a_s0   (coefs_s2[layer].exp_a),
        .exp_b_s0   (coefs_s2[layer].exp_b),
        .exponent_s5(exp_low_s7[layer])
    );

    brd_term_exponent u_exponent_high (
        .clk        (clk),
        .stage_en   (valid_pipe[EXP_STAGE-1:WORD_STAGE]),
        .row_s0     (row_t'(word_high_pipe[WORD_STAGE][layer]) * row_t'(P)),
        .exp_a_s0   (coefs_s2[layer].exp_a),
        .exp_b_s0   (coefs_s2[layer].exp_b),
        .exponent_s5(exp_high_s7[layer])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[EXP_STAGE-1]) begin
      bank_exps_s7 <= BANK_EXP_TABLE[column_pipe[EXP_STAGE-1]];
    end
  end

  // Stage 8, bank exponents, words and the lanes rotated onto the banks
  logic [NB_ROWS-1:0][P-1:0][3:0] exp_s8;
  group_t [NB_ROWS-1:0][P-1:0] word_s8;
  gf_t [NB_ROWS-1:0][P-1:0] change_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe[EXP_STAGE]) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int bank = 0; bank < P; bank++) begin
          logic high;
          logic [4:0] sum;
          high = lane_t'(bank) < rotate_pipe[EXP_STAGE][layer];
          sum  = 5'(high ? exp_high_s7[layer] : exp_low_s7[layer]) + 5'(bank_exps_s7[layer][bank]);
          exp_s8[layer][bank] <= (sum >= 5'd15) ? 4'(sum - 5'd15) : sum[3:0];
          word_s8[layer][bank] <= high ? word_high_pipe[EXP_STAGE][layer] :
              word_low_pipe[EXP_STAGE][layer];
          change_s8[layer][bank] <=
              change_pipe[EXP_STAGE][lane_t'(lane_t'(bank) - rotate_pipe[EXP_STAGE][layer])];
        end
      end
    end
  end

  // Stage 9, update values h * (old xor new)
  gf_t [NB_ROWS-1:0][P-1:0] value_s9;
  group_t [NB_ROWS-1:0][P-1:0] word_s9;
  logic valid_s9;

  assign valid_s9 = valid_pipe[VALUE_STAGE];

  always_ff @(posedge clk) begin
    if (valid_pipe[BANK_STAGE]) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int bank = 0; bank < P; bank++) begin
          value_s9[layer][bank] <= gf_mul(ALPHA_POWER[exp_s8[layer][bank]], change_s8[layer][bank]);
        end
      end
      word_s9 <= word_s8;
    end
  end

  // Stage 10, array update, or the copy from the load array at an attempt
  // start
  logic [NB_ROWS-1:0][P-1:0] rise_s9;
  logic [NB_ROWS-1:0][P-1:0] fall_s9;

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int bank = 0; bank < P; bank++) begin
        gf_t before_value;
        gf_t after_value;
        before_value = '0;
        for (int word = 0; word < GROUPS; word++) begin
          if (word_s9[layer][bank] == group_t'(word)) before_value = work_array[layer][word][bank];
        end
        after_value = before_value ^ value_s9[layer][bank];
        rise_s9[layer][bank] = before_value == '0 && after_value != '0;
        fall_s9[layer][bank] = before_value != '0 && after_value == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int word = 0; word < GROUPS; word++) begin
          for (int bank = 0; bank < P; bank++) begin
            work_array[layer][word][bank] <= copy_syndrome[layer][P*word+bank];
          end
        end
      end
    end else if (valid_s9) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int word = 0; word < GROUPS; word++) begin
          for (int bank = 0; bank < P; bank++) begin
            if (word_s9[layer][bank] == group_t'(word)) begin
              work_array[layer][word][bank] <= work_array[layer][word][bank] ^ value_s9[layer][bank];
            end
          end
        end
      end
    end
  end

  // Stage 11, count change of every layer
  logic valid_s10;
  logic [NB_ROWS-1:0][P-1:0] rise_s10;
  logic [NB_ROWS-1:0][P-1:0] fall_s10;
  layer_sum_t [NB_ROWS-1:0] layer_change_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      rise_s10 <= rise_s9;
      fall_s10 <= fall_s9;
    end
  end

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      layer_change_s10[layer] = layer_sum_t'($countones(rise_s10[layer])) -
          layer_sum_t'($countones(fall_s10[layer]));
    end
  end

  // Stage 12, count
  logic valid_s11;
  layer_sum_t [NB_ROWS-1:0] layer_change_s11;
  total_sum_t change_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) layer_change_s11 <= layer_change_s10;
  end

  always_comb begin
    change_s11 = '0;
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      change_s11 = change_s11 + total_sum_t'(layer_change_s11[layer]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_count <= '0;
    end else if (copy_valid) begin
      work_count <= copy_count;
    end else if (valid_s11) begin
      work_count <= work_count + count_t'(change_s11);
    end
  end

  assign work_busy = valid_s1 || (|valid_pipe) || valid_s10 || valid_s11;

endmodule
