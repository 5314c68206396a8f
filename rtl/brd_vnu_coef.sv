// Edge coefficient factors of the P lanes for one block and group
//
// Lane k of group g works on row P*g + k, so its coefficient
// alpha^(a + b*(P*g + k)) is the product of a lane factor alpha^(a + b*k),
// read from a table over (layer, column), and a group factor
// alpha^(b * (P*g mod 15)) that all lanes share. This stage only reads the
// tables. The lanes multiply the two factors in their next stage, because
// the lookups and the multiply together do not fit one cycle. The group
// factor is read as a row of powers per (layer, column), selected by the
// group's residue, so that the two lookups run side by side.
module brd_vnu_coef
  import brd_pkg::*, brd_gf_pkg::*, brd_code_pkg::*;
(
    input  logic           clk,
    input  logic           enable,
    input  layer_t         layer,
    input  col_t           column,
    input  group_t         group,
    output gf_t    [P-1:0] lane_factor_q,
    output gf_t            group_factor_q
);

  localparam int LAYER_CODES = 2 ** LAYER_W;
  localparam int COLUMN_CODES = 2 ** COL_W;
  localparam int GROUP_CODES = 2 ** GROUP_W;
  localparam int FIELD_ORDER = Q - 1;

  typedef logic [GF_W-1:0] exponent_t;
  typedef gf_t [LAYER_CODES-1:0][COLUMN_CODES-1:0][P-1:0] lane_table_t;
  typedef exponent_t [LAYER_CODES-1:0][COLUMN_CODES-1:0] step_table_t;
  typedef exponent_t [GROUP_CODES-1:0] residue_table_t;
  typedef gf_t [Q-1:0][Q-1:0] power_table_t;
  typedef gf_t [LAYER_CODES-1:0][COLUMN_CODES-1:0][Q-1:0] factor_table_t;

  // Tables built at elaboration
  // Codes past the end of the code (layer 3, unused columns and groups) read 0.
  function automatic lane_table_t lane_factors();
    lane_table_t table_value;
    table_value = '0;
    for (int lane = 0; lane < P; lane++) begin
      for (int layer_index = 0; layer_index < NB_ROWS; layer_index++) begin
        for (int column_index = 0; column_index < NB_COLS; column_index++) begin
          table_value[layer_index][column_index][lane] = GF_EXP[(CODE_EXP_A[layer_index][column_index]
              + CODE_EXP_B[layer_index][column_index] * lane) % FIELD_ORDER];
        end
      end
    end
    return table_value;
  endfunction

  function automatic step_table_t row_steps();
    step_table_t table_value;
    table_value = '0;
    for (int layer_index = 0; layer_index < NB_ROWS; layer_index++) begin
      for (int column_index = 0; column_index < NB_COLS; column_index++) begin
        table_value[layer_index][column_index] = exponent_t'(CODE_EXP_B[layer_index][column_index]);
      end
    end
    return table_value;
  endfunction

  function automatic residue_table_t group_residues();
    residue_table_t table_value;
    table_value = '0;
    for (int group_index = 0; group_index < GROUPS; group_index++) begin
      table_value[group_index] = exponent_t'((P * group_index) % FIELD_ORDER);
    end
    return table_value;
  endfunction

  function automatic power_table_t step_powers();
    power_table_t table_value;
    table_value = '0;
    for (int step = 0; step < FIELD_ORDER; step++) begin
      for (int residue = 0; residue < FIELD_ORDER; residue++) begin
        table_value[step][residue] = GF_EXP[(step*residue)%FIELD_ORDER];
      end
    end
    return table_value;
  endfunction

  localparam lane_table_t LANE_FACTOR = lane_factors();
  localparam step_table_t ROW_STEP = row_steps();
  localparam residue_table_t GROUP_RESIDUE = group_residues();
  localparam power_table_t STEP_POWER = step_powers();

  function automatic factor_table_t group_factors();
    factor_table_t table_value;
    for (int layer_index = 0; layer_index < LAYER_CODES; layer_index++) begin
      for (int column_index = 0; column_index < COLUMN_CODES; column_index++) begin
        table_value[layer_index][column_index] = STEP_POWER[ROW_STEP[layer_index][column_index]];
      end
    end
    return table_value;
  endfunction

  localparam factor_table_t GROUP_FACTOR = group_factors();

  // Group factor
  // The residue select comes last. Chaining the step lookup into the power
  // table put two table reads in series and missed 480 MHz at the shipped size.
  gf_t [Q-1:0] factor_row;
  exponent_t group_residue;

  assign factor_row = GROUP_FACTOR[layer][column];
  assign group_residue = GROUP_RESIDUE[group];

  always_ff @(posedge clk) begin
    if (enable) begin
      lane_factor_q  <= LANE_FACTOR[layer][column];
      group_factor_q <= factor_row[group_residue];
    end
  end

endmodule
