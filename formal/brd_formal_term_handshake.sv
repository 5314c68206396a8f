// Rules of the brd_term handshake toward brd_sched
module brd_formal_term_handshake
  import brd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic term_sched_start,
    input  buf_t term_sched_buffer,
    input  logic term_sched_continue,
    input  logic term_sched_stop,
    input  logic sched_term_iter_done,
    output logic start_ok,
    output logic decision_ok
);

  logic running;
  logic deciding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      deciding <= 1'b0;
    end else begin
      if (term_sched_start) running <= 1'b1;
      if (term_sched_stop) running <= 1'b0;
      if (sched_term_iter_done) deciding <= 1'b1;
      if (term_sched_continue || term_sched_stop) deciding <= 1'b0;
    end
  end

  // A start only between attempts, and one continue or stop after each
  // iteration end
  assign start_ok = !term_sched_start || (rst_n && !running && int'(term_sched_buffer) < NUM_CH_BUF);
  assign decision_ok = !(term_sched_continue || term_sched_stop) ||
      (rst_n && deciding && !(term_sched_continue && term_sched_stop));

endmodule
