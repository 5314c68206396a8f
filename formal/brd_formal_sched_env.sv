// brd_sched with the contract-timed retire side and a brd_term that keeps
// its handshake, reset in the first cycle only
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
    output logic       sched_cmd_valid,
    output issue_cmd_t sched_cmd,
    output logic       retire_valid,
    output issue_cmd_t retire_ctx,
    output logic       write_valid,
    output issue_cmd_t write_ctx,
    output logic       phase_overlap
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic pointer_valid;
  issue_cmd_t pointer_ctx;

  brd_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .term_sched_start       (term_sched_start),
      .term_sched_buffer      (term_sched_buffer),
      .term_sched_continue    (term_sched_continue),
      .term_sched_stop        (term_sched_stop),
      .sched_term_iter_done   (sched_term_iter_done),
      .mem_sched_retire_valid (pointer_valid),
      .mem_sched_retire_seq   (pointer_ctx.seq),
      .mem_sched_retire_layer (pointer_ctx.layer),
      .mem_sched_retire_group (pointer_ctx.group),
      .mem_sched_retire_column(pointer_ctx.column),
      .out_sched_staging_free (out_sched_staging_free),
      .sched_cmd_valid        (sched_cmd_valid),
      .sched_cmd              (sched_cmd)
  );

  brd_formal_retire_model u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_cmd_valid(sched_cmd_valid),
      .sched_cmd      (sched_cmd),
      .retire_valid   (retire_valid),
      .retire_ctx     (retire_ctx),
      .write_valid    (write_valid),
      .write_ctx      (write_ctx),
      .pointer_valid  (pointer_valid),
      .pointer_ctx    (pointer_ctx),
      .phase_overlap  (phase_overlap)
  );

  // Termination handshake, proved on brd_term by term_order
  logic start_ok;
  logic decision_ok;

  brd_formal_term_handshake u_handshake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .term_sched_start    (term_sched_start),
      .term_sched_buffer   (term_sched_buffer),
      .term_sched_continue (term_sched_continue),
      .term_sched_stop     (term_sched_stop),
      .sched_term_iter_done(sched_term_iter_done),
      .start_ok            (start_ok),
      .decision_ok         (decision_ok)
  );

  m_start_idle :
  assume property (@(posedge clk) start_ok);

  m_decision :
  assume property (@(posedge clk) decision_ok);

endmodule
