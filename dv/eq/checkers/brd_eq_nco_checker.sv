// Assertions and cover points of brd_eq_nco: window, error queue, interlocks, beat order
module brd_eq_nco_checker
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int INTERP_TAPS = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_nco_valid,
    input logic                        nco_in_ready,
    input logic                        ted_nco_valid,
    input logic [       READ_ID_W-1:0] ted_nco_read,
    input logic [          BEAT_W-1:0] ted_nco_beat,
    input logic signed [       TE_W-1:0] ted_nco_error,
    input logic                        zps_nco_valid,
    input logic [       READ_ID_W-1:0] zps_nco_read,
    input logic signed [     FREQ_W-1:0] zps_nco_freq,
    input logic signed [   PERIOD_W-1:0] zps_nco_phase,
    input logic                        lms_nco_resolved,
    input logic                        out_nco_ready,
    input logic                        nco_out_issue,
    input logic                        nco_interp_valid,
    input brd_eq_beat_t                nco_interp_beat,
    // Internal state
    input logic [                 2:0] window_count,
    input logic [                 2:0] distance,
    input logic                        head_valid,
    input logic                        issue_beat,
    input logic                        issue_end,
    input logic                        loop_setup,
    input logic                        loop_run,
    input logic                        loop_start,
    input logic                        te_needed,
    input logic                        jump_needed,
    input logic [       READ_ID_W-1:0] loop_read,
    input logic [          BEAT_W-1:0] loop_beat,
    input logic signed [   TE_W:0]     queue_head,
    input logic [       $clog2(D_T):0] queue_count,
    input logic                        queue_push,
    input logic                        ted_valid_r,
    input logic [       READ_ID_W-1:0] ted_read_r,
    input logic [          BEAT_W-1:0] ted_beat_r,
    input logic                        queue_pop,
    input logic signed [     FREQ_W-1:0] zps_jump_freq,
    input logic signed [   PERIOD_W-1:0] zps_jump_phase,
    input logic [                 3:0] fifo_count,
    input logic                        fifo_push,
    input logic [$clog2(D_L):0]        lms_outstanding,
    // Registered heads and gain mode against what they stand for
    input logic                        fifo_head_current,
    input logic                        queue_head_current,
    input logic                        gain_current
);

  localparam int WINDOW_BEATS = 5;
  localparam int FIFO_DEPTH = 8;

  // Errors and ZPS results seen at the ports, by read and beat
  localparam int SEEN_BEATS = 1 << BEAT_W;
  int te_seen[READ_SLOTS][SEEN_BEATS];
  logic [READ_SLOTS-1:0][SEEN_BEATS-1:0] te_known;
  logic [READ_SLOTS-1:0] zps_seen;
  longint zps_freq_seen[READ_SLOTS];
  longint zps_phase_seen[READ_SLOTS];

  // Records issued
  logic record_open;
  int record_read;
  int record_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_known <= '0;
      zps_seen <= '0;
    end else begin
      if (loop_setup) begin
        te_known[loop_read] <= '0;
        zps_seen[loop_read] <= 1'b0;
      end
      if (ted_nco_valid) begin
        te_known[ted_nco_read][ted_nco_beat] <= 1'b1;
        te_seen[ted_nco_read][ted_nco_beat] <= int'(ted_nco_error);
      end
      if (zps_nco_valid) begin
        zps_seen[zps_nco_read] <= 1'b1;
        zps_freq_seen[zps_nco_read] <= zps_nco_freq;
        zps_phase_seen[zps_nco_read] <= zps_nco_phase;
      end
    end
  end

  // Window
  assert property (@(posedge clk) disable iff (!rst_n) window_count <= 3'(WINDOW_BEATS))
  else $error("window holds %0d beats", window_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_nco_valid && nco_in_ready |-> window_count < 3'(WINDOW_BEATS))
  else $error("beat taken into a full window");

  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> distance <= 3'd2)
  else $error("head beat starts %0d window beats up", distance);

  // The error applied to beat m is TE(m - D_T) of the loop's own read
  logic te_bad;
  logic te_missing;

  always_comb begin
    int beat;
    beat = int'(loop_beat) - D_T;
    te_missing = loop_start && te_needed && !te_known[loop_read][BEAT_W'(beat)];
    te_bad = loop_start && te_needed && te_known[loop_read][BEAT_W'(beat)] &&
        longint'(queue_head) != -longint'(te_seen[loop_read][BEAT_W'(beat)]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !te_missing)
  else $error("read %0d beat %0d stepped before its error arrived", loop_read, loop_beat);

  assert property (@(posedge clk) disable iff (!rst_n) !te_bad)
  else $error("read %0d beat %0d stepped with another error than TE(m - D_T)", loop_read,
               loop_beat);

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= ($clog2(D_T) + 1)'(D_T))
  else $error("error queue holds %0d", queue_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> queue_count < ($clog2(D_T) + 1)'(D_T))
  else $error("error pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      ted_valid_r && loop_run && ted_read_r == loop_read && !issue_end &&
      ted_beat_r != '0 && te_known[loop_read][ted_beat_r-1'b1] |-> queue_push)
  else $error("error of beat %0d of the loop's read dropped", ted_beat_r);

  // ZPS jump of the loop's own read
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_start && jump_needed |-> zps_seen[loop_read] &&
      longint'(zps_jump_freq) == zps_freq_seen[loop_read] &&
      longint'(zps_jump_phase) == zps_phase_seen[loop_read])
  else $error("read %0d jump without its own ZPS result", loop_read);

  // Position FIFO
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 4'(FIFO_DEPTH))
  else $error("position FIFO holds %0d", fifo_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !issue_beat && !issue_end |-> fifo_count < 4'(FIFO_DEPTH))
  else $error("position pushed into a full FIFO");

  // Interlocks
  assert property (@(posedge clk) disable iff (!rst_n) nco_out_issue |-> out_nco_ready)
  else $error("issue without output credit");

  assert property (@(posedge clk) disable iff (!rst_n) nco_out_issue == (issue_beat || issue_end))
  else $error("issue pulse differs from the issue");

  assert property (@(posedge clk) disable iff (!rst_n) !(issue_beat && issue_end))
  else $error("beat and end token in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) issue_beat |-> lms_outstanding < D_L)
  else $error("beat issued before the LMS resolved beat g - D_L");

  assert property (@(posedge clk) disable iff (!rst_n) lms_nco_resolved |-> lms_outstanding != 0)
  else $error("LMS resolved a beat that was never issued");

  // Record order: beats 0 to M - 1 of a read, then its end token with M
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open <= 1'b0;
      record_read <= 0;
      record_beat <= 0;
    end else if (nco_interp_valid) begin
      record_open <= !nco_interp_beat.end_token;
      record_read <= int'(nco_interp_beat.read);
      record_beat <= nco_interp_beat.end_token ? 0 : int'(nco_interp_beat.beat) + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      nco_interp_valid && record_open |-> int'(nco_interp_beat.read) == record_read &&
      int'(nco_interp_beat.beat) == record_beat)
  else $error("record of read %0d beat %0d out of order", nco_interp_beat.read,
               nco_interp_beat.beat);

  assert property (@(posedge clk) disable iff (!rst_n)
      nco_interp_valid && !record_open |-> nco_interp_beat.beat == '0 && nco_interp_beat.first)
  else $error("read %0d does not start at beat 0", nco_interp_beat.read);

  assert property (@(posedge clk) disable iff (!rst_n)
      nco_interp_valid && !nco_interp_beat.end_token |-> !nco_interp_beat.length_error)
  else $error("length error on a beat that is not an end token");

  // Registered copies
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> fifo_head_current)
  else $error("position FIFO head register differs from the entry at the read pointer");

  assert property (@(posedge clk) disable iff (!rst_n) queue_count != '0 |-> queue_head_current)
  else $error("error queue head register differs from the entry at the read pointer");

  assert property (@(posedge clk) disable iff (!rst_n) loop_run |-> gain_current)
  else $error("gain mode flop differs from the bounds of the loop beat");

  // Issue cases
  cover property (@(posedge clk) disable iff (!rst_n) issue_beat && distance == 3'd2);

  cover property (@(posedge clk) disable iff (!rst_n)
      issue_end && nco_interp_valid == 1'b0 && !record_open);

  cover property (@(posedge clk) disable iff (!rst_n) head_valid && !out_nco_ready);

  cover property (@(posedge clk) disable iff (!rst_n)
      head_valid && out_nco_ready && lms_outstanding == D_L);

  cover property (@(posedge clk) disable iff (!rst_n)
      loop_start && jump_needed);

  cover property (@(posedge clk) disable iff (!rst_n) window_count == 3'(WINDOW_BEATS));

endmodule
