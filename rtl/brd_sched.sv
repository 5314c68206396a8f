// Layer scheduler. A three-stage generator walks layers, groups and columns
// and keeps the next command, with the retire position that its layer
// interlock needs, ready in registers, so the issue decision only compares
// registers with the retire pointer. The command is held while the interlock,
// an APP sub-bank clash with a predicted retire, the extrinsic bank hold time
// or the staging forbids it, and every iteration ends on its last retire.
module brd_sched
  import brd_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       term_sched_start,
    input  buf_t       term_sched_buffer,
    input  logic       term_sched_continue,
    input  logic       term_sched_stop,
    output logic       sched_term_iter_done,
    input  logic       mem_sched_retire_valid,
    input  seq_t       mem_sched_retire_seq,
    // The sequence number alone orders the layers, so the layer is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_t     mem_sched_retire_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  group_t     mem_sched_retire_group,
    input  col_t       mem_sched_retire_column,
    input  logic       out_sched_staging_free,
    output logic       sched_cmd_valid,
    output issue_cmd_t sched_cmd
);

  localparam int INDEX_W = LAYER_W + COL_W;
  localparam int ENTRIES = 2 ** INDEX_W;
  localparam int WIDE_W = GROUP_W + 2;
  localparam int LAST_LAYER = NB_ROWS - 1;
  localparam int PREDICT_AHEAD = LAT_LAST_TO_WRITE - LAT_CMD_TO_RAM;
  localparam int DELAY_LEN = PREDICT_AHEAD - 1;
  localparam int HOLD_W = $clog2(EXT_BANK_HOLD + 1);

  if (PREDICT_AHEAD < 3) begin : gen_bad_predict
    $error("brd_sched: the retire must follow the read by three cycles or more");
  end
  if (EXT_BANK_HOLD < 1) begin : gen_bad_hold
    $error("brd_sched: EXT_BANK_HOLD must be positive");
  end

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [HOLD_W-1:0] hold_t;

  // Interlock table of each layer and column. With the distance d between
  // the shift of the layer and that of the layer before it, group h waits for
  // group h + d / P, one further when d is not a multiple of P.
  typedef struct packed {
    wide_t step;
    wide_t step_extra;
    wide_t step_wrap;
  } step_t;

  typedef step_t [ENTRIES-1:0] step_table_t;

  function automatic step_table_t make_step_table();
    step_table_t table_value;
    int layer;
    int column;
    layer_t previous;
    int distance;
    int extra;
    for (int index = 0; index < ENTRIES; index++) begin
      table_value[index] = '0;
      layer = index >> COL_W;
      column = index % (2 ** COL_W);
      if (layer < NB_ROWS && column < NB_COLS) begin
        previous = layer_t'((layer + NB_ROWS - 1) % NB_ROWS);
        distance = (int'(code_shift(layer_t'(layer), col_t'(column))) + Z -
                    int'(code_shift(previous, col_t'(column)))) % Z;
        extra = (distance % P != 0) ? 1 : 0;
        table_value[index].step = wide_t'(distance / P);
        table_value[index].step_extra = wide_t'(distance / P + extra);
        table_value[index].step_wrap = wide_t'(distance / P + extra - GROUPS);
      end
    end
    return table_value;
  endfunction

  localparam step_table_t STEP_TABLE = make_step_table();

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DRAIN,
    DECIDE
  } state_t;

  state_t state;

  // Generator stages
  logic advance_s1;
  logic advance_s2;
  layer_t walk_layer_s0;
  group_t walk_group_s0;
  col_t walk_column_s0;
  logic walk_last_col_s0;
  logic walk_last_group_s0;

  logic walk_valid_s1;
  layer_t walk_layer_s1;
  group_t walk_group_s1;
  col_t walk_column_s1;
  logic walk_last_col_s1;
  logic walk_last_group_s1;
  step_t walk_step_s1;
  wide_t need_plain_s1;
  wide_t need_extra_s1;
  group_t need_wrap_s1;
  group_t need_group_s1;

  logic head_valid_s2;
  layer_t head_layer_s2;
  group_t head_group_s2;
  col_t head_column_s2;
  logic head_first_col_s2;
  logic head_last_col_s2;
  logic head_last_group_s2;
  logic head_layer_start_s2;
  group_t head_need_group_s2;

  // Attempt
  logic attempt_first_iter;
  buf_t attempt_buffer;
  seq_t issue_seq;
  seq_t issue_seq_before;

  // Retire pointer, held between retires
  seq_t held_seq;
  group_t held_group;
  col_t held_column;

  // Extrinsic banks
  ext_bank_t ext_bank_next;
  hold_t [NUM_EXT_BANKS-1:0] ext_hold_count;
  logic ext_bank_free;

  // Retire prediction
  logic [DELAY_LEN-1:0] predict_delay;
  logic predict_write_active;
  col_t predict_write_column;

  // Decision
  logic head_channel_src;
  logic pointer_new_ok;
  logic pointer_held_ok;
  logic interlock_ok;
  logic bank_ok;
  logic ext_ok;
  logic staging_ok;
  logic issue;
  logic layer_end;
  logic iteration_end;
  logic retire_new_last;
  logic retire_held_last;

  // Walk order
  assign walk_last_col_s0 = walk_column_s0 == col_t'(NB_COLS - 1);
  assign walk_last_group_s0 = walk_group_s0 == group_t'(GROUPS - 1);

  assign advance_s2 = !head_valid_s2 || issue;
  assign advance_s1 = !walk_valid_s1 || advance_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_layer_s0  <= '0;
      walk_group_s0  <= '0;
      walk_column_s0 <= '0;
    end else if (advance_s1) begin
      if (!walk_last_col_s0) begin
        walk_column_s0 <= walk_column_s0 + col_t'(1);
      end else begin
        walk_column_s0 <= '0;
        if (!walk_last_group_s0) begin
          walk_group_s0 <= walk_group_s0 + group_t'(1);
        end else begin
          walk_group_s0 <= '0;
          walk_layer_s0 <= (walk_layer_s0 == layer_t'(LAST_LAYER)) ? '0 :
              walk_layer_s0 + layer_t'(1);
        end
      end
    end
  end

  // Table lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s1 <= 1'b0;
      walk_layer_s1 <= '0;
      walk_group_s1 <= '0;
      walk_column_s1 <= '0;
      walk_last_col_s1 <= 1'b0;
      walk_last_group_s1 <= 1'b0;
      walk_step_s1 <= '0;
    end else if (advance_s1) begin
      walk_valid_s1 <= 1'b1;
      walk_layer_s1 <= walk_layer_s0;
      walk_group_s1 <= walk_group_s0;
      walk_column_s1 <= walk_column_s0;
      walk_last_col_s1 <= walk_last_col_s0;
      walk_last_group_s1 <= walk_last_group_s0;
      walk_step_s1 <= STEP_TABLE[{walk_layer_s0, walk_column_s0}];
    end
  end

  // Interlock target, the later of the one or two groups read
  assign need_plain_s1 = wide_t'(walk_group_s1) + walk_step_s1.step;
  assign need_extra_s1 = wide_t'(walk_group_s1) + walk_step_s1.step_extra;
  assign need_wrap_s1  = group_t'(wide_t'(walk_group_s1) + walk_step_s1.step_wrap);

  always_comb begin
    if (need_plain_s1 >= wide_t'(GROUPS)) begin
      need_group_s1 = need_wrap_s1;
    end else if (need_extra_s1 >= wide_t'(GROUPS)) begin
      need_group_s1 = group_t'(GROUPS - 1);
    end else begin
      need_group_s1 = group_t'(need_extra_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_s2 <= 1'b0;
      head_layer_s2 <= '0;
      head_group_s2 <= '0;
      head_column_s2 <= '0;
      head_first_col_s2 <= 1'b0;
      head_last_col_s2 <= 1'b0;
      head_last_group_s2 <= 1'b0;
      head_layer_start_s2 <= 1'b0;
      head_need_group_s2 <= '0;
    end else if (advance_s2) begin
      head_valid_s2 <= walk_valid_s1;
      head_layer_s2 <= walk_layer_s1;
      head_group_s2 <= walk_group_s1;
      head_column_s2 <= walk_column_s1;
      head_first_col_s2 <= walk_column_s1 == '0;
      head_last_col_s2 <= walk_last_col_s1;
      head_last_group_s2 <= walk_last_group_s1;
      head_layer_start_s2 <= walk_column_s1 == '0 && walk_group_s1 == '0;
      head_need_group_s2 <= need_group_s1;
    end
  end

  // Layer interlock. The pointer is compared on the sequence number, so a
  // pointer left from an earlier layer, iteration or attempt never passes.
  function automatic logic pointer_passes(input seq_t seq, input group_t group, input col_t column,
                                          input seq_t layer_seq, input seq_t before_seq,
                                          input group_t need_group, input col_t need_column);
    logic position_passed;
    position_passed = (group > need_group) || (group == need_group && column >= need_column);
    return (seq == layer_seq) || (seq == before_seq && position_passed);
  endfunction

  assign head_channel_src = attempt_first_iter && head_layer_s2 == '0;
  assign pointer_new_ok = mem_sched_retire_valid && pointer_passes(
      mem_sched_retire_seq,
      mem_sched_retire_group,
      mem_sched_retire_column,
      issue_seq,
      issue_seq_before,
      head_need_group_s2,
      head_column_s2
  );
  assign pointer_held_ok = pointer_passes(
      held_seq,
      held_group,
      held_column,
      issue_seq,
      issue_seq_before,
      head_need_group_s2,
      head_column_s2
  );
  assign interlock_ok = head_channel_src || pointer_new_ok || pointer_held_ok;

  // A read and a retire write never share an APP sub-bank
  assign bank_ok = !(predict_write_active && predict_write_column[0] == head_column_s2[0]);

  assign ext_ok = !head_first_col_s2 || ext_bank_free;

  assign staging_ok = !(attempt_first_iter && head_layer_start_s2 &&
      head_layer_s2 == layer_t'(LAST_LAYER)) || out_sched_staging_free;

  assign issue = state == RUN && head_valid_s2 && interlock_ok && bank_ok && ext_ok && staging_ok;
  assign layer_end = head_last_col_s2 && head_last_group_s2;
  assign iteration_end = layer_end && head_layer_s2 == layer_t'(LAST_LAYER);

  // Command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_valid <= 1'b0;
      sched_cmd <= '0;
    end else begin
      sched_cmd_valid <= issue;
      if (issue) begin
        sched_cmd.layer <= head_layer_s2;
        sched_cmd.group <= head_group_s2;
        sched_cmd.column <= head_column_s2;
        sched_cmd.seq <= issue_seq;
        sched_cmd.buffer <= attempt_buffer;
        sched_cmd.ext_bank <= ext_bank_next;
        sched_cmd.first_iter <= attempt_first_iter;
        sched_cmd.channel_src <= head_channel_src;
        sched_cmd.first_col <= head_first_col_s2;
        sched_cmd.last_col <= head_last_col_s2;
      end
    end
  end

  // Layer sequence number, counted by rst_n alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq <= '0;
      issue_seq_before <= '1;
    end else if (issue && layer_end) begin
      issue_seq <= issue_seq + seq_t'(1);
      issue_seq_before <= issue_seq;
    end
  end

  // After reset the pointer reads as the end of the layer before the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_seq <= '1;
      held_group <= group_t'(GROUPS - 1);
      held_column <= col_t'(NB_COLS - 1);
    end else if (mem_sched_retire_valid) begin
      held_seq <= mem_sched_retire_seq;
      held_group <= mem_sched_retire_group;
      held_column <= mem_sched_retire_column;
    end
  end

  // Extrinsic bank rotation and hold time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_bank_next <= '0;
    end else if (issue && head_last_col_s2) begin
      ext_bank_next <= (ext_bank_next == ext_bank_t'(NUM_EXT_BANKS - 1)) ? '0 :
          ext_bank_next + ext_bank_t'(1);
    end
  end

  for (genvar bank = 0; bank < NUM_EXT_BANKS; bank++) begin : gen_ext_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ext_hold_count[bank] <= '0;
      end else if (issue && head_last_col_s2 && ext_bank_next == ext_bank_t'(bank)) begin
        ext_hold_count[bank] <= hold_t'(EXT_BANK_HOLD - 1);
      end else if (ext_hold_count[bank] != '0) begin
        ext_hold_count[bank] <= ext_hold_count[bank] - hold_t'(1);
      end
    end
  end

  always_comb begin
    ext_bank_free = 1'b0;
    for (int bank = 0; bank < NUM_EXT_BANKS; bank++) begin
      if (ext_bank_next == ext_bank_t'(bank)) ext_bank_free = ext_hold_count[bank] == '0;
    end
  end

  // Retire prediction. The register pair describes the APP write that will
  // meet the read of a command decided now, from the last columns issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_delay <= '0;
      predict_write_active <= 1'b0;
      predict_write_column <= '0;
    end else begin
      predict_delay <= {predict_delay[DELAY_LEN-2:0], issue && head_last_col_s2};
      if (predict_delay[DELAY_LEN-1]) begin
        predict_write_active <= 1'b1;
        predict_write_column <= '0;
      end else if (predict_write_active) begin
        predict_write_active <= predict_write_column != col_t'(NB_COLS - 1);
        predict_write_column <= predict_write_column + col_t'(1);
      end
    end
  end

  // Iteration boundary
  assign retire_new_last = mem_sched_retire_valid && mem_sched_retire_seq == issue_seq_before &&
      mem_sched_retire_group == group_t'(GROUPS - 1) &&
      mem_sched_retire_column == col_t'(NB_COLS - 1);
  assign retire_held_last = held_seq == issue_seq_before && held_group == group_t'(GROUPS - 1) &&
      held_column == col_t'(NB_COLS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      sched_term_iter_done <= 1'b0;
      attempt_first_iter <= 1'b0;
      attempt_buffer <= '0;
    end else begin
      sched_term_iter_done <= 1'b0;
      case (state)
        IDLE: begin
          if (term_sched_start) begin
            state <= RUN;
            attempt_first_iter <= 1'b1;
            attempt_buffer <= term_sched_buffer;
          end
        end
        RUN: begin
          if (issue && iteration_end) begin
            state <= DRAIN;
          end
        end
        DRAIN: begin
          if (retire_new_last || retire_held_last) begin
            state <= DECIDE;
            sched_term_iter_done <= 1'b1;
          end
        end
        DECIDE: begin
          if (term_sched_stop) begin
            state <= IDLE;
          end else if (term_sched_continue) begin
            state <= RUN;
            attempt_first_iter <= 1'b0;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

endmodule
