// Trellis EMS check node, P lanes. On the issue side every command gets its
// old C2V, rebuilt from the stored row state or zero in the first iteration.
// The V2C lists of a group are accumulated into the compressed row state, and
// after the last column the finished state is stored and the new C2V of every
// column leaves on consecutive cycles.
module brd_cnu
  import brd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               sched_cmd_valid,
    // Only the column and flags of a command are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_cmd_t         sched_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               mem_cnu_state_valid,
    input  row_state_t [P-1:0] mem_cnu_state,
    output logic               cnu_vnu_old_valid,
    output c2v_t       [P-1:0] cnu_vnu_old,
    input  logic               vnu_cnu_valid,
    input  issue_cmd_t         vnu_cnu_cmd,
    input  v2c_t       [P-1:0] vnu_cnu_list,
    output logic               cnu_vnu_new_valid,
    output issue_cmd_t         cnu_vnu_new_ctx,
    output c2v_t       [P-1:0] cnu_vnu_new,
    output logic               cnu_mem_state_valid,
    output layer_t             cnu_mem_state_layer,
    output group_t             cnu_mem_state_group,
    output row_state_t [P-1:0] cnu_mem_state
);

  // Old C2V stages, counted in cycles from the command
  // The row state comes straight from the RAM one cycle after the read, is
  // registered, and then takes the three generator stages.
  localparam int OLD_CHOICE = LAT_CMD_TO_RAM + 2;
  localparam int OLD_PAIR = OLD_CHOICE + 1;
  localparam int OLD_MIN = OLD_CHOICE + 2;

  // List expansion, accumulator, then the three generator stages
  localparam int NEW_STAGES = 5;
  localparam col_t LAST_COLUMN = col_t'(NB_COLS - 1);

  if (OLD_MIN + 1 != LAT_ISSUE_DATA) begin : gen_old_latency
    $error("old C2V needs LAT_ISSUE_DATA = %0d", OLD_MIN + 1);
  end
  if (LAT_CNU_LAST_TO_NEW != NEW_STAGES) begin : gen_new_latency
    $error("new C2V needs LAT_CNU_LAST_TO_NEW = %0d", NEW_STAGES);
  end

  // Command delay for the old C2V
  logic [OLD_MIN:1] old_valid_s;
  logic [OLD_MIN:1] old_first_iter_s;
  col_t [OLD_CHOICE:1] old_column_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid_s <= '0;
      cnu_vnu_old_valid <= 1'b0;
    end else begin
      old_valid_s <= {old_valid_s[OLD_MIN-1:1], sched_cmd_valid};
      cnu_vnu_old_valid <= old_valid_s[OLD_MIN];
    end
  end

  always_ff @(posedge clk) begin
    if (sched_cmd_valid) begin
      old_first_iter_s[1] <= sched_cmd.first_iter;
      old_column_s[1] <= sched_cmd.column;
    end
    for (int stage = 2; stage <= OLD_MIN; stage++) begin
      if (old_valid_s[stage-1]) begin
        old_first_iter_s[stage] <= old_first_iter_s[stage-1];
      end
    end
    for (int stage = 2; stage <= OLD_CHOICE; stage++) begin
      if (old_valid_s[stage-1]) begin
        old_column_s[stage] <= old_column_s[stage-1];
      end
    end
  end

  // The generator stages idle in the first iteration, and the output stage
  // loads zero in their place.
  logic old_choice_en;
  logic old_pair_en;

  assign old_choice_en = old_valid_s[OLD_CHOICE] && !old_first_iter_s[OLD_CHOICE];
  assign old_pair_en   = old_valid_s[OLD_PAIR] && !old_first_iter_s[OLD_PAIR];

  // Accumulator command
  logic acc_valid_s1;
  issue_cmd_t acc_cmd_s1;
  logic acc_finish_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
    end else begin
      acc_valid_s1 <= vnu_cnu_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vnu_cnu_valid) begin
      acc_cmd_s1 <= vnu_cnu_cmd;
    end
  end

  assign acc_finish_s1 = acc_valid_s1 && acc_cmd_s1.last_col;

  // Output phase
  // A finished group starts its phase at column 0. Last columns are at least
  // NB_COLS cycles apart, so a new phase can only start in the cycle after
  // the previous one has sent its last column to the choice stage.
  logic phase_active;
  col_t phase_column;
  issue_cmd_t phase_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase_column <= '0;
      cnu_mem_state_valid <= 1'b0;
    end else begin
      cnu_mem_state_valid <= acc_finish_s1;
      if (acc_finish_s1) begin
        phase_active <= 1'b1;
        phase_column <= '0;
      end else if (phase_active) begin
        if (phase_column == LAST_COLUMN) begin
          phase_active <= 1'b0;
        end else begin
          phase_column <= phase_column + col_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_finish_s1) begin
      phase_ctx <= acc_cmd_s1;
    end
  end

  assign cnu_mem_state_layer = phase_ctx.layer;
  assign cnu_mem_state_group = phase_ctx.group;

  // New C2V context
  issue_cmd_t new_ctx_s0;
  logic new_valid_s1;
  logic new_valid_s2;
  issue_cmd_t new_ctx_s1;
  issue_cmd_t new_ctx_s2;

  always_comb begin
    new_ctx_s0 = phase_ctx;
    new_ctx_s0.column = phase_column;
    new_ctx_s0.first_col = phase_column == '0;
    new_ctx_s0.last_col = phase_column == LAST_COLUMN;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_s1 <= 1'b0;
      new_valid_s2 <= 1'b0;
      cnu_vnu_new_valid <= 1'b0;
    end else begin
      new_valid_s1 <= phase_active;
      new_valid_s2 <= new_valid_s1;
      cnu_vnu_new_valid <= new_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_active) begin
      new_ctx_s1 <= new_ctx_s0;
    end
    if (new_valid_s1) begin
      new_ctx_s2 <= new_ctx_s1;
    end
    if (new_valid_s2) begin
      cnu_vnu_new_ctx <= new_ctx_s2;
    end
  end

  // Lanes
  for (genvar lane = 0; lane < P; lane++) begin : gen_lane
    brd_cnu_lane u_lane (
        .clk                (clk),
        .mem_cnu_state_valid(mem_cnu_state_valid),
        .mem_cnu_state      (mem_cnu_state[lane]),
        .old_choice_en_s3   (old_choice_en),
        .old_column_s3      (old_column_s[OLD_CHOICE]),
        .old_pair_en_s4     (old_pair_en),
        .old_min_en_s5      (old_valid_s[OLD_MIN]),
        .old_zero_s5        (old_first_iter_s[OLD_MIN]),
        .cnu_vnu_old        (cnu_vnu_old[lane]),
        .vnu_cnu_valid      (vnu_cnu_valid),
        .vnu_cnu_list       (vnu_cnu_list[lane]),
        .acc_valid_s1       (acc_valid_s1),
        .acc_first_col_s1   (acc_cmd_s1.first_col),
        .acc_last_col_s1    (acc_cmd_s1.last_col),
        .acc_column_s1      (acc_cmd_s1.column),
        .cnu_mem_state      (cnu_mem_state[lane]),
        .new_choice_en_s0   (phase_active),
        .new_column_s0      (phase_column),
        .new_pair_en_s1     (new_valid_s1),
        .new_min_en_s2      (new_valid_s2),
        .cnu_vnu_new        (cnu_vnu_new[lane])
    );
  end

endmodule
