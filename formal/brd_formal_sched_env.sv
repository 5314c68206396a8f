// brd_sched with the delay-line retire side and a brd_term that keeps its
// handshake, as the hazard proof runs them
module brd_formal_sched_env
  import brd_pkg::*;
(
    input  logic       clk,
    input  logic       term_sched_start,
    input  buf_t       term_sched_buffer,
    input  logic       term_sched_continue,
    input  logic       term_sched_stop,
    input  logic       out_sched_staging_free,
    output logic       rst_n,
    output logic       sched_term_iter_done,
    output logic       retire_valid,
    output issue_cmd_t retire_ctx,
    output logic       phase_overlap,
    output logic       unit_iteration,
    output logic       unit_first_iteration,
    output logic       unit_before_staging,
    output logic [LAT_MEM_WRITE+1:1] beat_before
);

  localparam int LAST_LAYER = NB_ROWS - 1;
  localparam int LENGTH = LAT_LAST_TO_WRITE + NB_COLS;
  localparam int RETIRE_AT = LAT_LAST_TO_RETIRE;

  // The hazard wrapper holds the unit, the retire model and the handshake
  // rules of brd_term, and asserts the lemmas that the induction rests on
  brd_formal_sched_hazard u_hazard (
      .clk                   (clk),
      .term_sched_start      (term_sched_start),
      .term_sched_buffer     (term_sched_buffer),
      .term_sched_continue   (term_sched_continue),
      .term_sched_stop       (term_sched_stop),
      .out_sched_staging_free(out_sched_staging_free)
  );

  logic sched_cmd_valid;
  issue_cmd_t sched_cmd;
  logic [LENGTH:0] line_valid;
  issue_cmd_t [LENGTH:0] line_cmd;

  assign rst_n = u_hazard.rst_n;
  assign sched_term_iter_done = u_hazard.sched_term_iter_done;
  assign sched_cmd_valid = u_hazard.sched_cmd_valid;
  assign sched_cmd = u_hazard.sched_cmd;
  assign line_valid = u_hazard.line_valid;
  assign line_cmd = u_hazard.line_cmd;

  // Output phase. Column j of a group retires RETIRE_AT + j cycles after its
  // last column, LAT_MEM_WRITE cycles ahead of its APP write. A phase overlaps
  // when a group starts its phase while the group before is still in its own.
  always_comb begin
    retire_valid = 1'b0;
    retire_ctx = '0;
    phase_overlap = 1'b0;
    for (int column = 0; column < NB_COLS; column++) begin
      if (line_valid[RETIRE_AT+column]) begin
        retire_valid = 1'b1;
        retire_ctx = line_cmd[RETIRE_AT+column];
        retire_ctx.column = col_t'(column);
        retire_ctx.first_col = column == 0;
        retire_ctx.last_col = column == NB_COLS - 1;
        if (column != 0 && line_valid[RETIRE_AT]) phase_overlap = 1'b1;
      end
    end
  end

  // Unit state for the lemmas of the contract: the iteration as brd_sched
  // runs it, and whether nothing of layer 2 has been issued in it yet
  logic head_before_layer2;
  logic layer2_issued;

  assign unit_iteration = u_hazard.state_run || u_hazard.state_drain ||
      (u_hazard.state_decide && sched_term_iter_done);
  assign unit_first_iteration = u_hazard.u_sched.attempt_first_iter;

  assign head_before_layer2 = !u_hazard.u_sched.head_valid_s2 ||
      (int'(u_hazard.u_sched.head_layer_s2) != LAST_LAYER ||
       (u_hazard.u_sched.head_group_s2 == '0 && u_hazard.u_sched.head_column_s2 == '0));

  always_comb begin
    layer2_issued = sched_cmd_valid && int'(sched_cmd.layer) == LAST_LAYER;
    for (int position = 0; position <= LENGTH; position++) begin
      if (line_valid[position] && int'(line_cmd[position].layer) == LAST_LAYER) begin
        layer2_issued = 1'b1;
      end
    end
  end

  assign unit_before_staging = u_hazard.state_run && head_before_layer2 && !layer2_issued;

  // Beats k cycles back are still on the line
  always_comb begin
    for (int back = 1; back <= LAT_MEM_WRITE + 1; back++) begin
      beat_before[back] = |line_valid[RETIRE_AT+back+:NB_COLS];
    end
  end

endmodule
