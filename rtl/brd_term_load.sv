// Load syndromes, one array of M checks per channel buffer with its count of
// nonzero checks. Each ingest beat brings two channel hard decisions, which
// reach six checks (two rows of every layer) through an eleven-stage pipeline
// of row, coefficient, product, array read, array update and count. The
// sector-loaded event is delayed past that pipeline, so the count is final
// when it leaves.
module brd_term_load
  import brd_pkg::*;
  import brd_code_pkg::*;
  import brd_gf_pkg::*;
#(
    localparam int CHECK_COUNT_W = $clog2(M + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_term_load_valid,
    input  buf_t                            in_term_load_buffer,
    input  logic                            in_term_load_first,
    input  col_t                            in_term_load_column,
    input  row_t                            in_term_load_offset,
    input  gf_t  [              1:0]        in_term_load_hd,
    input  logic                            in_term_ready_valid,
    input  buf_t                            in_term_ready_buffer,
    output logic                            load_done_valid,
    output buf_t                            load_done_buffer,
    input  buf_t                            select_buffer,
    output gf_t  [      NB_ROWS-1:0][Z-1:0] select_syndrome,
    output logic [CHECK_COUNT_W-1:0]        select_count
);

  localparam int SYMBOLS = 2;
  localparam int EXP_LAT = 5;
  localparam int ROW_STAGE = 2;
  localparam int VALUE_STAGE = ROW_STAGE + EXP_LAT + 1;
  localparam int SELECT_STAGE = VALUE_STAGE - 1;
  localparam int COUNT_STAGE = VALUE_STAGE + 3;
  localparam int DONE_DELAY = COUNT_STAGE - 1;
  localparam int TABLE_COLS = 2 ** COL_W;
  localparam int WIDE_ROW_W = ROW_W + 1;
  localparam int DELTA_W = 4;

  typedef logic [CHECK_COUNT_W-1:0] count_t;
  typedef logic [WIDE_ROW_W-1:0] wide_row_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef gf_t [NB_ROWS-1:0][Z-1:0] syndrome_t;
  typedef row_t [NB_ROWS-1:0][SYMBOLS-1:0] rows_t;

  // Code tables by column
  typedef struct packed {
    row_t       shift;
    logic [3:0] exp_a;
    logic [3:0] exp_b;
  } block_t;

  typedef block_t [NB_ROWS-1:0] column_blocks_t;
  typedef column_blocks_t [TABLE_COLS-1:0] block_table_t;

  function automatic block_table_t make_block_table();
    block_table_t table_value;
    for (int column = 0; column < TABLE_COLS; column++) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        table_value[column][layer] = '0;
        if (column < NB_COLS) begin
          table_value[column][layer].shift = code_shift(layer_t'(layer), col_t'(column));
          table_value[column][layer].exp_a = 4'(CODE_EXP_A[layer][column]);
          table_value[column][layer].exp_b = 4'(CODE_EXP_B[layer][column]);
        end
      end
    end
    return table_value;
  endfunction

  localparam block_table_t BLOCK_TABLE = make_block_table();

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

  syndrome_t [NUM_CH_BUF-1:0] load_array;
  count_t [NUM_CH_BUF-1:0] load_count;

  // Stage 1, input and code lookup
  logic valid_s1;
  buf_t buffer_s1;
  logic first_s1;
  row_t offset_s1;
  gf_t [SYMBOLS-1:0] hd_s1;
  column_blocks_t blocks_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_term_load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_term_load_valid) begin
      buffer_s1 <= in_term_load_buffer;
      first_s1 <= in_term_load_first;
      offset_s1 <= in_term_load_offset;
      hd_s1 <= in_term_load_hd;
      blocks_s1 <= BLOCK_TABLE[in_term_load_column];
    end
  end

  // Stage 2, check rows (c - s) mod Z and (c + 1 - s) mod Z
  rows_t rows_s1;

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        wide_row_t difference;
        row_t wrapped;
        difference = wide_row_t'(offset_s1) + wide_row_t'(symbol) -
            wide_row_t'(blocks_s1[layer].shift);
        wrapped = row_t'(wide_row_t'(offset_s1) + wide_row_t'(symbol) + wide_row_t'(Z) -
                         wide_row_t'(blocks_s1[layer].shift));
        rows_s1[layer][symbol] = difference[WIDE_ROW_W-1] ? wrapped : row_t'(difference);
      end
    end
  end

  logic [VALUE_STAGE:ROW_STAGE] valid_pipe;
  buf_t buffer_pipe[ROW_STAGE:VALUE_STAGE];
  logic first_pipe[ROW_STAGE:VALUE_STAGE];
  gf_t [SYMBOLS-1:0] hd_pipe[ROW_STAGE:VALUE_STAGE-1];
  rows_t rows_pipe[ROW_STAGE:VALUE_STAGE];
  logic [NB_ROWS-1:0][3:0] exp_a_s2;
  logic [NB_ROWS-1:0][3:0] exp_b_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe[ROW_STAGE] <= valid_s1;
      for (int stage = ROW_STAGE + 1; stage <= VALUE_STAGE; stage++) begin
        valid_pipe[stage] <= valid_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      buffer_pipe[ROW_STAGE] <= buffer_s1;
      first_pipe[ROW_STAGE] <= first_s1;
      hd_pipe[ROW_STAGE] <= hd_s1;
      rows_pipe[ROW_STAGE] <= rows_s1;
    end
    for (int stage = ROW_STAGE + 1; stage <= VALUE_STAGE; stage++) begin
      if (valid_pipe[stage-1]) begin
        buffer_pipe[stage] <= buffer_pipe[stage-1];
        first_pipe[stage]  <= first_pipe[stage-1];
        rows_pipe[stage]   <= rows_pipe[stage-1];
        if (stage < VALUE_STAGE) hd_pipe[stage] <= hd_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        exp_a_s2[layer] <= blocks_s1[layer].exp_a;
        exp_b_s2[layer] <= blocks_s1[layer].exp_b;
      end
    end
  end

  // Stages 3 to 7, coefficient exponents
  localparam int EXP_STAGE = ROW_STAGE + EXP_LAT;

  logic [NB_ROWS-1:0][SYMBOLS-1:0][3:0] exponent_s7;

  for (genvar layer = 0; layer < NB_ROWS; layer++) begin : gen_layer
    for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : gen_symbol
      brd_term_exponent u_exponent (
          .clk        (clk),
          .stage_en   (valid_pipe[EXP_STAGE-1:ROW_STAGE]),
          .row_s0     (rows_pipe[ROW_STAGE][layer][symbol]),
          .exp_a_s0   (exp_a_s2[layer]),
          .exp_b_s0   (exp_b_s2[layer]),
          .exponent_s5(exponent_s7[layer][symbol])
      );
    end
  end

  // Stage 8, update values h * z
  gf_t [NB_ROWS-1:0][SYMBOLS-1:0] value_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe[EXP_STAGE]) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
          value_s8[layer][symbol] <=
              gf_mul(ALPHA_POWER[exponent_s7[layer][symbol]], hd_pipe[EXP_STAGE][symbol]);
        end
      end
    end
  end

  // Row and buffer selects of the array read, one-hot
  logic valid_s6;
  buf_t buffer_s6;
  rows_t rows_s6;
  logic [NUM_CH_BUF-1:0] buffer_select_s7;
  logic [NB_ROWS-1:0][SYMBOLS-1:0][Z-1:0] row_select_s7;

  assign valid_s6  = valid_pipe[SELECT_STAGE-1];
  assign buffer_s6 = buffer_pipe[SELECT_STAGE-1];
  assign rows_s6   = rows_pipe[SELECT_STAGE-1];

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        buffer_select_s7[buffer] <= buffer_s6 == buf_t'(buffer);
      end
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
          for (int row = 0; row < Z; row++) begin
            row_select_s7[layer][symbol][row] <= rows_s6[layer][symbol] == row_t'(row);
          end
        end
      end
    end
  end

  // Stage 8, array read one beat ahead of the update. The array does not yet
  // hold the write of the beat that is one stage ahead, so that write and its
  // first-beat clear are captured beside the read and applied in stage 9.
  logic valid_s7;
  buf_t buffer_s7;
  rows_t rows_s7;
  logic valid_s8;
  buf_t buffer_s8;
  logic first_s8;
  rows_t rows_s8;
  gf_t [NB_ROWS-1:0][SYMBOLS-1:0] read_s7;
  gf_t [NB_ROWS-1:0][SYMBOLS-1:0] forward_s7;
  logic forward_clear_s7;

  assign valid_s7  = valid_pipe[SELECT_STAGE];
  assign buffer_s7 = buffer_pipe[SELECT_STAGE];
  assign rows_s7   = rows_pipe[SELECT_STAGE];
  assign valid_s8  = valid_pipe[VALUE_STAGE];
  assign buffer_s8 = buffer_pipe[VALUE_STAGE];
  assign first_s8  = first_pipe[VALUE_STAGE];
  assign rows_s8   = rows_pipe[VALUE_STAGE];

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        read_s7[layer][symbol] = '0;
        for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
          for (int bit_index = 0; bit_index < GF_W; bit_index++) begin
            logic [Z-1:0] row_bits;
            for (int row = 0; row < Z; row++) begin
              row_bits[row] = load_array[buffer][layer][row][bit_index];
            end
            read_s7[layer][symbol][bit_index] |= buffer_select_s7[buffer] &&
                |(row_select_s7[layer][symbol] & row_bits);
          end
        end
      end
    end
  end

  // Write of the beat in stage 8
  logic buffer_match_s7;

  assign buffer_match_s7  = valid_s8 && buffer_s8 == buffer_s7;
  assign forward_clear_s7 = buffer_match_s7 && first_s8;

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        forward_s7[layer][symbol] = '0;
        for (int ahead = 0; ahead < SYMBOLS; ahead++) begin
          if (buffer_match_s7 && rows_s8[layer][ahead] == rows_s7[layer][symbol]) begin
            forward_s7[layer][symbol] ^= value_s8[layer][ahead];
          end
        end
      end
    end
  end

  gf_t [NB_ROWS-1:0][SYMBOLS-1:0] read_s8;
  gf_t [NB_ROWS-1:0][SYMBOLS-1:0] forward_s8;
  logic forward_clear_s8;

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      read_s8 <= read_s7;
      forward_s8 <= forward_s7;
      forward_clear_s8 <= forward_clear_s7;
    end
  end

  // Stage 9, array update. The first beat of a sector clears its array in
  // the same cycle as its own updates.
  logic [NB_ROWS-1:0][SYMBOLS-1:0] rise_s8;
  logic [NB_ROWS-1:0][SYMBOLS-1:0] fall_s8;

  always_comb begin
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        gf_t before_value;
        gf_t after_value;
        before_value = (forward_clear_s8 ? '0 : read_s8[layer][symbol]) ^ forward_s8[layer][symbol];
        if (first_s8) before_value = '0;
        after_value = before_value ^ value_s8[layer][symbol];
        rise_s8[layer][symbol] = before_value == '0 && after_value != '0;
        fall_s8[layer][symbol] = before_value != '0 && after_value == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (valid_s8 && buffer_s8 == buf_t'(buffer)) begin
        for (int layer = 0; layer < NB_ROWS; layer++) begin
          for (int row = 0; row < Z; row++) begin
            logic hit_low;
            logic hit_high;
            hit_low  = rows_s8[layer][0] == row_t'(row);
            hit_high = rows_s8[layer][1] == row_t'(row);
            if (hit_low || hit_high || first_s8) begin
              load_array[buffer][layer][row] <=
                  (first_s8 ? '0 : load_array[buffer][layer][row]) ^
                  (hit_low ? value_s8[layer][0] : '0) ^ (hit_high ? value_s8[layer][1] : '0);
            end
          end
        end
      end
    end
  end

  // Stage 10, count change of the beat
  logic valid_s9;
  buf_t buffer_s9;
  logic first_s9;
  logic [NB_ROWS-1:0][SYMBOLS-1:0] rise_s9;
  logic [NB_ROWS-1:0][SYMBOLS-1:0] fall_s9;
  delta_t change_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      buffer_s9 <= buffer_s8;
      first_s9  <= first_s8;
      rise_s9   <= rise_s8;
      fall_s9   <= fall_s8;
    end
  end

  always_comb begin
    change_s9 = '0;
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        change_s9 = change_s9 + delta_t'(rise_s9[layer][symbol]) - delta_t'(fall_s9[layer][symbol]);
      end
    end
  end

  // Stage 11, count
  logic   valid_s10;
  buf_t   buffer_s10;
  logic   first_s10;
  delta_t change_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      buffer_s10 <= buffer_s9;
      first_s10  <= first_s9;
      change_s10 <= change_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        if (valid_s10 && buffer_s10 == buf_t'(buffer)) begin
          load_count[buffer] <= (first_s10 ? '0 : load_count[buffer]) + count_t'(change_s10);
        end
      end
    end
  end

  // Sector loaded, once its last beat is counted. A ready in the cycle of
  // the last beat is still late enough.
  logic [DONE_DELAY-1:0] done_valid_pipe;
  buf_t done_buffer_pipe[DONE_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_pipe <= '0;
    end else begin
      done_valid_pipe <= {done_valid_pipe[DONE_DELAY-2:0], in_term_ready_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_term_ready_valid) done_buffer_pipe[0] <= in_term_ready_buffer;
    for (int stage = 1; stage < DONE_DELAY; stage++) begin
      if (done_valid_pipe[stage-1]) done_buffer_pipe[stage] <= done_buffer_pipe[stage-1];
    end
  end

  assign load_done_valid  = done_valid_pipe[DONE_DELAY-1];
  assign load_done_buffer = done_buffer_pipe[DONE_DELAY-1];

  always_comb begin
    select_syndrome = '0;
    select_count = '0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (select_buffer == buf_t'(buffer)) begin
        select_syndrome = load_array[buffer];
        select_count = load_count[buffer];
      end
    end
  end

endmodule
