// Sector length and credit rules of brd_eq_out, as proved by eq_order and eq_credit
module brd_eq_formal_rules_checker
  import brd_eq_pkg::*;
#(
    parameter int N_BITS = 36480,
    parameter int DEPTH = 64,
    parameter int MARK_DELAY = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          nco_out_issue,
    input logic                          fir_units_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input brd_eq_beat_t                  fir_units_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          sync_units_valid,
    input brd_eq_mark_t                  sync_units_mark,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic                          m_axis_tlast,
    // Internal state
    input logic                          exit_valid,
    input logic                          exit_end_token,
    input logic [READ_ID_W-1:0]          exit_read,
    input logic [BEAT_W-1:0]             exit_beat,
    input logic                          head_valid,
    input logic [READ_ID_W-1:0]          head_read,
    input logic [$clog2(DEPTH+1)-1:0]    reserved,
    input logic [MARK_DELAY-1:0]         delay_valid,
    input logic                          pending_valid,
    input logic                          push_valid,
    input logic [$clog2(DEPTH+1)-1:0]    memory_count
);

  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;

  // Formed beats and outcome of the read in each slot
  int formed[READ_SLOTS];
  logic [READ_SLOTS-1:0] known;
  logic [READ_SLOTS-1:0] found;
  int mark_end[READ_SLOTS];
  int sent;
  int in_flight;
  logic fire;
  int expected;

  assign fire = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
      sent <= 0;
      in_flight <= 0;
    end else begin
      if (fir_units_valid) begin
        if (fir_units_beat.first) begin
          known[fir_units_beat.read] <= 1'b0;
        end
        formed[fir_units_beat.read] <= fir_units_beat.end_token ? int'(fir_units_beat.beat) :
            int'(fir_units_beat.beat) + 1;
      end
      if (sync_units_valid) begin
        known[sync_units_mark.read] <= 1'b1;
        found[sync_units_mark.read] <= sync_units_mark.found;
        mark_end[sync_units_mark.read] <= SAMPLES_PER_BEAT * int'(sync_units_mark.beat) +
            int'(sync_units_mark.offset);
      end
      if (fire) begin
        sent <= m_axis_tlast ? 0 : sent + 1;
      end
      in_flight <= in_flight + int'(nco_out_issue) - int'(fir_units_valid);
    end
  end

  // A found read gives max(1, ceil(n / 8)) beats, at most N_BITS / 8, with n
  // the data samples formed so far, and a miss gives one beat.
  always_comb begin
    int data;
    data = SAMPLES_PER_BEAT * formed[head_read] - 1 - mark_end[head_read];
    expected = 1;
    if (found[head_read] && data > SAMPLES_PER_BEAT) begin
      expected = (data + SAMPLES_PER_BEAT - 1) / SAMPLES_PER_BEAT;
    end
    if (expected > SECTOR_BEATS) begin
      expected = SECTOR_BEATS;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fire |-> known[head_read])
  else $error("output beat of slot %0d before its read's outcome", head_read);

  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> (m_axis_tlast ? sent + 1 == expected : sent + 1 < expected))
  else $error("sector beat %0d with tlast %b, %0d beats expected", sent, m_axis_tlast, expected);

  // The mark outcome comes as its deciding beat or token leaves the delay line
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_units_valid |-> exit_valid && exit_read == sync_units_mark.read &&
      exit_beat == sync_units_mark.beat && !(exit_end_token && sync_units_mark.found))
  else $error("mark outcome of slot %0d beat %0d away from its exit", sync_units_mark.read,
               sync_units_mark.beat);

  // Every credit taken is a beat or token in flight, waiting or queued
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved) == in_flight + $countones(delay_valid) + int'(pending_valid) +
      int'(push_valid) + int'(memory_count) + int'(head_valid))
  else $error("%0d credits taken, %0d beats and tokens held", reserved,
               in_flight + $countones(delay_valid) + int'(pending_valid) + int'(push_valid) +
               int'(memory_count) + int'(head_valid));

  assert property (@(posedge clk) disable iff (!rst_n) !(push_valid && int'(memory_count) == DEPTH))
  else $error("output queue written when full");

endmodule
