// Hard-decision staging of the information symbols, written from the layer-2
// hard decisions of every iteration and read one output beat at a time.
// Symbol n sits in bank n mod 16 at word n / 16. A write pipeline turns each
// lane's row into its symbol index, then steers the P lanes onto their banks,
// which are always distinct because P consecutive symbols of a column are.
module brd_out_staging
  import brd_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        vnu_hd_valid,
    // Only the position of the context is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_cmd_t                  vnu_hd_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gf_t        [         P-1:0] vnu_hd_new,
    output logic                        write_pending,
    input  logic                        read_valid,
    input  logic       [STG_ADDR_W-1:0] read_word,
    output gf_t        [  CH_BANKS-1:0] read_data
);

  localparam int LAST_LAYER = NB_ROWS - 1;
  localparam int BANK_W = $clog2(CH_BANKS);
  localparam int SYMBOL_W = ($clog2(K) > BANK_W) ? $clog2(K) : BANK_W + 1;
  localparam int WIDE_ROW_W = ROW_W + 1;

  typedef logic [SYMBOL_W-1:0] symbol_t;
  typedef logic [WIDE_ROW_W-1:0] wide_row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [STG_ADDR_W-1:0] word_t;
  localparam int COLUMN_SLOTS = 2 ** COL_W;

  typedef symbol_t [COLUMN_SLOTS-1:0] base_table_t;
  typedef row_t [COLUMN_SLOTS-1:0] shift_table_t;

  // First symbol and last-layer shift of each information column
  // The tables are padded to a power of two, so no column index reads past
  // the end.
  function automatic base_table_t make_base_table();
    base_table_t table_value;
    table_value = '0;
    for (int column = 0; column < INFO_COLS; column++) begin
      table_value[column] = symbol_t'(column * Z);
    end
    return table_value;
  endfunction

  function automatic shift_table_t make_shift_table();
    shift_table_t table_value;
    table_value = '0;
    for (int column = 0; column < INFO_COLS; column++) begin
      table_value[column] = code_shift(layer_t'(LAST_LAYER), col_t'(column));
    end
    return table_value;
  endfunction

  localparam base_table_t BASE_TABLE = make_base_table();
  localparam shift_table_t SHIFT_TABLE = make_shift_table();

  logic hd_info;

  logic write_valid_s1;
  col_t column_s1;
  group_t group_s1;
  gf_t [P-1:0] hd_s1;

  logic write_valid_s2;
  symbol_t base_s2;
  row_t window_s2;
  gf_t [P-1:0] hd_s2;

  logic write_valid_s3;
  symbol_t base_s3;
  row_t [P-1:0] position_s3;
  gf_t [P-1:0] hd_s3;

  logic write_valid_s4;
  bank_t [P-1:0] lane_bank_s4;
  word_t [P-1:0] lane_word_s4;
  gf_t [P-1:0] hd_s4;

  logic [CH_BANKS-1:0] bank_write_s5;
  word_t [CH_BANKS-1:0] bank_word_s5;
  gf_t [CH_BANKS-1:0] bank_hd_s5;

  wide_row_t window_sum;
  symbol_t [P-1:0] lane_symbol;
  logic [CH_BANKS-1:0] bank_write;
  word_t [CH_BANKS-1:0] bank_word;
  gf_t [CH_BANKS-1:0] bank_hd;

  assign hd_info = vnu_hd_valid && vnu_hd_ctx.layer == layer_t'(LAST_LAYER) &&
      vnu_hd_ctx.column < col_t'(INFO_COLS);

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      write_valid_s2 <= 1'b0;
      write_valid_s3 <= 1'b0;
      write_valid_s4 <= 1'b0;
      bank_write_s5  <= '0;
    end else begin
      write_valid_s1 <= hd_info;
      write_valid_s2 <= write_valid_s1;
      write_valid_s3 <= write_valid_s2;
      write_valid_s4 <= write_valid_s3;
      bank_write_s5  <= bank_write;
    end
  end

  assign write_pending = hd_info || write_valid_s1 || write_valid_s2 || write_valid_s3 ||
      write_valid_s4 || |bank_write_s5;

  // Hard decisions in
  always_ff @(posedge clk) begin
    if (hd_info) begin
      column_s1 <= vnu_hd_ctx.column;
      group_s1 <= vnu_hd_ctx.group;
      hd_s1 <= vnu_hd_new;
    end
  end

  // Window start (P*g + s(2, j)) mod Z
  assign window_sum = wide_row_t'(P * int'(group_s1)) + wide_row_t'(SHIFT_TABLE[column_s1]);

  always_ff @(posedge clk) begin
    if (write_valid_s1) begin
      base_s2 <= BASE_TABLE[column_s1];
      window_s2 <= (window_sum >= wide_row_t'(Z)) ? row_t'(window_sum - wide_row_t'(Z)) :
          row_t'(window_sum);
      hd_s2 <= hd_s1;
    end
  end

  // Lane positions (window + k) mod Z
  always_ff @(posedge clk) begin
    if (write_valid_s2) begin
      for (int lane = 0; lane < P; lane++) begin
        wide_row_t position;
        position = wide_row_t'(window_s2) + wide_row_t'(lane);
        position_s3[lane] <= (position >= wide_row_t'(Z)) ? row_t'(position - wide_row_t'(Z)) :
            row_t'(position);
      end
      base_s3 <= base_s2;
      hd_s3   <= hd_s2;
    end
  end

  // Symbol index, split into bank and word
  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      lane_symbol[lane] = base_s3 + symbol_t'(position_s3[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_s3) begin
      for (int lane = 0; lane < P; lane++) begin
        lane_bank_s4[lane] <= lane_symbol[lane][BANK_W-1:0];
        lane_word_s4[lane] <= word_t'(lane_symbol[lane] >> BANK_W);
      end
      hd_s4 <= hd_s3;
    end
  end

  // Lanes onto banks
  always_comb begin
    bank_write = '0;
    bank_word = '0;
    bank_hd = '0;
    for (int bank = 0; bank < CH_BANKS; bank++) begin
      for (int lane = 0; lane < P; lane++) begin
        if (write_valid_s4 && lane_bank_s4[lane] == bank_t'(bank)) begin
          bank_write[bank] = 1'b1;
          bank_word[bank] = bank_word[bank] | lane_word_s4[lane];
          bank_hd[bank] = bank_hd[bank] | hd_s4[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_s4) begin
      bank_word_s5 <= bank_word;
      bank_hd_s5   <= bank_hd;
    end
  end

  // Banks
  for (genvar bank = 0; bank < CH_BANKS; bank++) begin : gen_bank
    gf_t word_q[STG_DEPTH];

    always_ff @(posedge clk) begin
      if (bank_write_s5[bank]) begin
        word_q[bank_word_s5[bank]] <= bank_hd_s5[bank];
      end
    end

    if (STG_DEPTH == 2 ** STG_ADDR_W) begin : gen_full_read
      always_ff @(posedge clk) begin
        if (read_valid) begin
          read_data[bank] <= word_q[read_word];
        end
      end
    end else begin : gen_guarded_read
      always_ff @(posedge clk) begin
        if (read_valid) begin
          read_data[bank] <= (read_word < word_t'(STG_DEPTH)) ? word_q[read_word] : '0;
        end
      end
    end
  end

endmodule
