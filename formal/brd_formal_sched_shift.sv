// Two copies of brd_sched whose sequence numbers and extrinsic banks differ by
// a constant run alike
module brd_formal_sched_shift
  import brd_pkg::*;
(
    input logic clk,
    input logic term_sched_start,
    input buf_t term_sched_buffer,
    input logic term_sched_continue,
    input logic term_sched_stop,
    input logic out_sched_staging_free,
    input seq_t offset,
    input ext_bank_t bank_offset
);

  localparam int LENGTH = LAT_LAST_TO_WRITE + NB_COLS;

  // No reset: both copies start in any state, the second one with every
  // sequence number lower by the offset and every extrinsic bank turned on
  // by the bank offset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  logic [1:0] iter_done;
  logic [1:0] cmd_valid;
  issue_cmd_t [1:0] cmd;
  logic [1:0] pointer_valid;
  issue_cmd_t [1:0] pointer_ctx;
  logic [1:0][LENGTH:0] line_valid;
  issue_cmd_t [1:0][LENGTH:0] line_cmd;
  logic [1:0] write_valid;
  issue_cmd_t [1:0] write_ctx;

  for (genvar copy = 0; copy < 2; copy++) begin : gen_copy
    brd_sched u_sched (
        .clk                    (clk),
        .rst_n                  (1'b1),
        .term_sched_start       (term_sched_start),
        .term_sched_buffer      (term_sched_buffer),
        .term_sched_continue    (term_sched_continue),
        .term_sched_stop        (term_sched_stop),
        .sched_term_iter_done   (iter_done[copy]),
        .mem_sched_retire_valid (pointer_valid[copy]),
        .mem_sched_retire_seq   (pointer_ctx[copy].seq),
        .mem_sched_retire_layer (pointer_ctx[copy].layer),
        .mem_sched_retire_group (pointer_ctx[copy].group),
        .mem_sched_retire_column(pointer_ctx[copy].column),
        .out_sched_staging_free (out_sched_staging_free),
        .sched_cmd_valid        (cmd_valid[copy]),
        .sched_cmd              (cmd[copy])
    );

    brd_formal_retire_model u_retire (
        .clk            (clk),
        .rst_n          (1'b1),
        .sched_cmd_valid(cmd_valid[copy]),
        .sched_cmd      (cmd[copy]),
        .line_valid     (line_valid[copy]),
        .line_cmd       (line_cmd[copy]),
        .write_valid    (write_valid[copy]),
        .write_ctx      (write_ctx[copy]),
        .pointer_valid  (pointer_valid[copy]),
        .pointer_ctx    (pointer_ctx[copy])
    );
  end

  // The offsets stay the same
  seq_t shift;
  ext_bank_t bank_shift;

  always_ff @(posedge clk) begin
    shift <= first ? offset : shift;
    bank_shift <= first ? bank_offset : bank_shift;
  end

  function automatic ext_bank_t turned(input ext_bank_t bank);
    return ext_bank_t'((int'(bank) + int'(bank_shift)) % NUM_EXT_BANKS);
  endfunction

  // Every register of the second copy equals the first one's, less the shift
  // where it holds a sequence number
  issue_cmd_t cmd_shifted;
  logic same;

  always_comb begin
    cmd_shifted = cmd[0];
    cmd_shifted.seq = cmd[0].seq - shift;
    cmd_shifted.ext_bank = turned(cmd[0].ext_bank);
    same = gen_copy[1].u_sched.walk_layer_s0 == gen_copy[0].u_sched.walk_layer_s0 &&
        gen_copy[1].u_sched.walk_group_s0 == gen_copy[0].u_sched.walk_group_s0 &&
        gen_copy[1].u_sched.walk_column_s0 == gen_copy[0].u_sched.walk_column_s0 &&
        gen_copy[1].u_sched.walk_valid_s1 == gen_copy[0].u_sched.walk_valid_s1 &&
        gen_copy[1].u_sched.walk_layer_s1 == gen_copy[0].u_sched.walk_layer_s1 &&
        gen_copy[1].u_sched.walk_group_s1 == gen_copy[0].u_sched.walk_group_s1 &&
        gen_copy[1].u_sched.walk_column_s1 == gen_copy[0].u_sched.walk_column_s1 &&
        gen_copy[1].u_sched.walk_last_col_s1 == gen_copy[0].u_sched.walk_last_col_s1 &&
        gen_copy[1].u_sched.walk_last_group_s1 == gen_copy[0].u_sched.walk_last_group_s1 &&
        gen_copy[1].u_sched.walk_step_s1 == gen_copy[0].u_sched.walk_step_s1 &&
        gen_copy[1].u_sched.head_valid_s2 == gen_copy[0].u_sched.head_valid_s2 &&
        gen_copy[1].u_sched.head_layer_s2 == gen_copy[0].u_sched.head_layer_s2 &&
        gen_copy[1].u_sched.head_group_s2 == gen_copy[0].u_sched.head_group_s2 &&
        gen_copy[1].u_sched.head_column_s2 == gen_copy[0].u_sched.head_column_s2 &&
        gen_copy[1].u_sched.head_first_col_s2 == gen_copy[0].u_sched.head_first_col_s2 &&
        gen_copy[1].u_sched.head_last_col_s2 == gen_copy[0].u_sched.head_last_col_s2 &&
        gen_copy[1].u_sched.head_last_group_s2 == gen_copy[0].u_sched.head_last_group_s2 &&
        gen_copy[1].u_sched.head_layer_start_s2 == gen_copy[0].u_sched.head_layer_start_s2 &&
        gen_copy[1].u_sched.head_need_group_s2 == gen_copy[0].u_sched.head_need_group_s2 &&
        gen_copy[1].u_sched.issue_seq == gen_copy[0].u_sched.issue_seq - shift &&
        gen_copy[1].u_sched.issue_seq_before == gen_copy[0].u_sched.issue_seq_before - shift &&
        gen_copy[1].u_sched.held_seq == gen_copy[0].u_sched.held_seq - shift &&
        gen_copy[1].u_sched.held_group == gen_copy[0].u_sched.held_group &&
        gen_copy[1].u_sched.held_column == gen_copy[0].u_sched.held_column &&
        int'(gen_copy[0].u_sched.ext_bank_next) < NUM_EXT_BANKS &&
        int'(cmd[0].ext_bank) < NUM_EXT_BANKS &&
        gen_copy[1].u_sched.ext_bank_next == turned(gen_copy[0].u_sched.ext_bank_next) &&
        gen_copy[1].u_sched.predict_delay == gen_copy[0].u_sched.predict_delay &&
        gen_copy[1].u_sched.predict_write_active == gen_copy[0].u_sched.predict_write_active &&
        gen_copy[1].u_sched.predict_write_column == gen_copy[0].u_sched.predict_write_column &&
        gen_copy[1].u_sched.state == gen_copy[0].u_sched.state &&
        gen_copy[1].u_sched.attempt_first_iter == gen_copy[0].u_sched.attempt_first_iter &&
        gen_copy[1].u_sched.attempt_buffer == gen_copy[0].u_sched.attempt_buffer &&
        iter_done[1] == iter_done[0] && cmd_valid[1] == cmd_valid[0] &&
        cmd[1] == cmd_shifted && line_valid[1] == line_valid[0];
    for (int bank = 0; bank < NUM_EXT_BANKS; bank++) begin
      if (gen_copy[1].u_sched.ext_hold_count[turned(ext_bank_t'(bank))] !=
          gen_copy[0].u_sched.ext_hold_count[bank]) begin
        same = 1'b0;
      end
    end
    for (int position = 0; position <= LENGTH; position++) begin
      if (line_valid[0][position] &&
          (line_cmd[1][position].layer != line_cmd[0][position].layer ||
           line_cmd[1][position].group != line_cmd[0][position].group ||
           line_cmd[1][position].seq != line_cmd[0][position].seq - shift)) begin
        same = 1'b0;
      end
    end
  end

  always_comb begin
    if (first) begin
      m_shifted_start :
      assume (same && shift == offset && bank_shift == bank_offset &&
              int'(bank_offset) < NUM_EXT_BANKS);
    end else begin
      a_shifted : assert (same);
    end
    c_shifted_done : cover (!first && iter_done[0] && shift != '0 && bank_shift != '0);
  end

endmodule
