// Scheduler and datapath as brd_term and brd_out see them
module brd_formal_decoder_model
  import brd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               term_sched_start,
    input  logic               term_sched_continue,
    input  logic               out_sched_staging_free,
    input  logic               choose_done,
    input  logic               choose_beat,
    input  issue_cmd_t         choose_ctx,
    input  gf_t        [P-1:0] choose_hd_old,
    input  gf_t        [P-1:0] choose_hd_new,
    output logic               sched_term_iter_done,
    output logic               vnu_hd_valid,
    output issue_cmd_t         vnu_hd_ctx,
    output gf_t        [P-1:0] vnu_hd_old,
    output gf_t        [P-1:0] vnu_hd_new,
    output logic               iteration_running,
    output logic               staging_wait
);

  // The last retire is written two cycles after its beat, shows on the
  // pointer a cycle later, and brd_sched registers the done pulse from it,
  // so the pulse comes LAST_BEAT_TO_DONE cycles after the beat at the
  // earliest. quiet counts the cycles since the last beat.
  localparam int LAST_BEAT_TO_DONE = LAT_MEM_WRITE + 2;
  localparam int QUIET_W = $clog2(LAST_BEAT_TO_DONE + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  logic   first_iteration;
  logic   staging_granted;
  quiet_t quiet;
  logic   layer2_beat;

  assign layer2_beat = choose_ctx.layer == layer_t'(NB_ROWS - 1);
  assign staging_wait = iteration_running && first_iteration && !staging_granted;

  assign vnu_hd_valid = rst_n && iteration_running && choose_beat &&
      int'(choose_ctx.layer) < NB_ROWS && !(layer2_beat && staging_wait);
  assign vnu_hd_ctx = choose_ctx;
  assign vnu_hd_old = choose_hd_old;
  assign vnu_hd_new = choose_hd_new;

  assign sched_term_iter_done = rst_n && iteration_running && choose_done && !vnu_hd_valid &&
      quiet == quiet_t'(LAST_BEAT_TO_DONE) && !staging_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_running <= 1'b0;
      first_iteration <= 1'b0;
      staging_granted <= 1'b0;
      quiet <= quiet_t'(LAST_BEAT_TO_DONE);
    end else begin
      if (term_sched_start || term_sched_continue) begin
        iteration_running <= 1'b1;
        first_iteration   <= term_sched_start;
        staging_granted   <= 1'b0;
      end else if (sched_term_iter_done) begin
        iteration_running <= 1'b0;
      end
      if (staging_wait && out_sched_staging_free) staging_granted <= 1'b1;
      if (vnu_hd_valid) begin
        quiet <= quiet_t'(1);
      end else if (quiet != quiet_t'(LAST_BEAT_TO_DONE)) begin
        quiet <= quiet + quiet_t'(1);
      end
    end
  end

endmodule
