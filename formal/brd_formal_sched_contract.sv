// Iteration contract of brd_sched as brd_term sees it
module brd_formal_sched_contract
  import brd_pkg::*;
(
    input logic clk,
    input logic term_sched_start,
    input buf_t term_sched_buffer,
    input logic term_sched_continue,
    input logic term_sched_stop,
    input logic out_sched_staging_free
);

  localparam int LAST_BEAT_TO_DONE = LAT_MEM_WRITE + 2;

  logic rst_n;
  logic sched_term_iter_done;
  logic retire_valid;
  issue_cmd_t retire_ctx;
  logic phase_overlap;
  logic unit_iteration;
  logic unit_first_iteration;
  logic unit_before_staging;
  logic [LAST_BEAT_TO_DONE-1:1] beat_before;

  // The retire of the retire side is the hard-decision beat of brd_term
  brd_formal_sched_env u_env (
      .clk                   (clk),
      .term_sched_start      (term_sched_start),
      .term_sched_buffer     (term_sched_buffer),
      .term_sched_continue   (term_sched_continue),
      .term_sched_stop       (term_sched_stop),
      .out_sched_staging_free(out_sched_staging_free),
      .rst_n                 (rst_n),
      .sched_term_iter_done  (sched_term_iter_done),
      .retire_valid          (retire_valid),
      .retire_ctx            (retire_ctx),
      .phase_overlap         (phase_overlap),
      .unit_iteration        (unit_iteration),
      .unit_first_iteration  (unit_first_iteration),
      .unit_before_staging   (unit_before_staging),
      .beat_before           (beat_before)
  );

  // Iteration as the decoder model of term_order runs it: from a start or
  // continue pulse to the done pulse, with the staging seen free once in the
  // first iteration of an attempt
  logic iteration_open;
  logic first_iteration;
  logic staging_granted;
  logic staging_wait;

  assign staging_wait = iteration_open && first_iteration && !staging_granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iteration_open  <= 1'b0;
      first_iteration <= 1'b0;
      staging_granted <= 1'b0;
    end else begin
      if (term_sched_start || term_sched_continue) begin
        iteration_open  <= 1'b1;
        first_iteration <= term_sched_start;
        staging_granted <= 1'b0;
      end else if (sched_term_iter_done) begin
        iteration_open <= 1'b0;
      end
      if (staging_wait && out_sched_staging_free) staging_granted <= 1'b1;
    end
  end

  // Cycles since the last hard-decision beat, saturating
  localparam int QUIET_W = $clog2(LAST_BEAT_TO_DONE + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  quiet_t quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= quiet_t'(LAST_BEAT_TO_DONE);
    end else if (retire_valid) begin
      quiet <= quiet_t'(1);
    end else if (quiet != quiet_t'(LAST_BEAT_TO_DONE)) begin
      quiet <= quiet + quiet_t'(1);
    end
  end

  // A done pulse only in an open iteration, once, and with the staging seen
  // free in the first iteration
  a_done_in_iteration :
  assert property (@(posedge clk)
      !(rst_n && sched_term_iter_done) || (iteration_open && !term_sched_start &&
                                           !term_sched_continue && !staging_wait));

  // No done pulse before LAST_BEAT_TO_DONE cycles after the last beat
  a_done_quiet :
  assert property (@(posedge clk)
      !(rst_n && sched_term_iter_done) || (!retire_valid && quiet == quiet_t'(LAST_BEAT_TO_DONE)));

  // Beats only in an open iteration, of a layer of the code, and no layer-2
  // beat of a first iteration before the staging was seen free
  a_beat_in_iteration :
  assert property (@(posedge clk)
      !(rst_n && retire_valid) || (iteration_open && !term_sched_start && !term_sched_continue &&
                                   int'(retire_ctx.layer) < NB_ROWS));

  a_beat_staging :
  assert property (@(posedge clk)
      !(rst_n && retire_valid && retire_ctx.layer == layer_t'(NB_ROWS - 1)) || !staging_wait);

  // The model itself: output phases never meet
  a_model_phases :
  assert property (@(posedge clk) !rst_n || !phase_overlap);

  // Induction lemmas. The iteration is the one brd_sched runs, the staging
  // is still awaited only before anything of layer 2 was issued, and the
  // beats of the last cycles are still on the retire line.
  quiet_t quiet_expected;

  always_comb begin
    quiet_expected = quiet_t'(LAST_BEAT_TO_DONE);
    for (int back = LAST_BEAT_TO_DONE - 1; back >= 1; back--) begin
      if (beat_before[back]) quiet_expected = quiet_t'(back);
    end
  end

  a_lemma_iteration :
  assert property (@(posedge clk)
      !rst_n || (iteration_open == unit_iteration && first_iteration == unit_first_iteration));

  a_lemma_staging :
  assert property (@(posedge clk) !rst_n || !staging_wait || unit_before_staging);

  a_lemma_quiet :
  assert property (@(posedge clk) !rst_n || quiet == quiet_expected);

  // Reachability: a hard-decision beat in an open iteration
  c_beat :
  cover property (@(posedge clk) rst_n && retire_valid && iteration_open);

endmodule
