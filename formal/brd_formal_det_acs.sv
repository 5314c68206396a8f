// Candidate bound proof of brd_det_acs with free branch metrics
module brd_formal_det_acs
  import brd_det_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int STATE = 0
) (
    input logic                              clk,
    input logic                              start_in,
    input logic                              step,
    input logic [NUM_BRANCHES-1:0][BM_W-1:0] bm
);

  localparam int HALF_STATES = NUM_STATES / 2;
  localparam int STATE_BITS = $clog2(NUM_STATES);
  localparam int CANDIDATE_BOUND = (STATE_BITS + 1) * BM_MAX;

  // Trellis of the unit
  function automatic int predecessor(input int s, input int x);
    return BACKWARD ? x * HALF_STATES + s / 2 : 2 * (s % HALF_STATES) + x;
  endfunction

  function automatic int branch(input int s, input int x);
    return BACKWARD ? x * NUM_STATES + s : (s / HALF_STATES) * NUM_STATES + 2 * (s % HALF_STATES) + x;
  endfunction

  // Two states that differ only in state bit i share this many bits at the
  // end away from the newest decision, the oldest bits forward and the
  // newest backward
  function automatic int shared_bits(input int i);
    return BACKWARD ? STATE_BITS - 1 - i : i;
  endfunction

  // Reset and start in the first cycle, free starts later
  logic first = 1'b1;
  logic rst_n;
  logic start;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;
  assign start = first || start_in;

  // Unit under proof
  logic [NUM_STATES-1:0][PM_W-1:0] pm;

  brd_det_acs #(
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .step (step),
      .bm   (bm),
      .pm   (pm)
  );

  // Candidates of every compare
  localparam logic signed [PM_W-1:0] GAP_LIMIT = PM_W'(CANDIDATE_BOUND);

  logic [NUM_STATES-1:0][1:0][PM_W-1:0] candidate;
  logic [NUM_STATES-1:0][PM_W-1:0] candidate_gap;
  logic [NUM_STATES-1:0] gap_ok;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int x = 0; x < 2; x++) begin
        candidate[s][x] = pm[predecessor(s, x)] + PM_W'(bm[branch(s, x)]);
      end
      candidate_gap[s] = candidate[s][1] - candidate[s][0];
      gap_ok[s] = $signed(candidate_gap[s]) <= GAP_LIMIT && $signed(candidate_gap[s]) >= -GAP_LIMIT;
    end
  end

  // Checks of every state. Differences wrap modulo 2^PM_W and are read as
  // signed, as the unit reads them. A state passes when its metric differs
  // from each state one bit away by no more than the lemma allows, and the
  // two candidates of every compare that takes it as the first predecessor
  // differ by at most 5 * BM_MAX.
  logic [NUM_STATES-1:0] state_ok;

  always_comb begin
    logic signed [PM_W-1:0] spread;
    logic signed [PM_W-1:0] limit;
    for (int s = 0; s < NUM_STATES; s++) begin
      state_ok[s] = 1'b1;
      for (int t = 0; t < NUM_STATES; t++) begin
        if (predecessor(t, 0) == s && !gap_ok[t]) begin
          state_ok[s] = 1'b0;
        end
      end
      for (int i = 0; i < STATE_BITS; i++) begin
        spread = pm[s] - pm[s^(1<<i)];
        limit  = PM_W'((STATE_BITS - shared_bits(i)) * BM_MAX);
        if (spread > limit || spread < -limit) state_ok[s] = 1'b0;
      end
    end
  end

  // Selection. The wrapper unwraps the metrics around the first predecessor
  // of each compare and compares the true candidates without wrap. The
  // unwrapped difference is the true one while the state spread lemma holds,
  // so under the candidate bound the unit must keep the same candidate.
  localparam int TRUE_W = PM_W + 2;

  logic [NUM_STATES-1:0][PM_W-1:0] source;
  logic [NUM_STATES-1:0][1:0][PM_W-1:0] choice;
  logic [NUM_STATES-1:0] keep_second;
  logic [NUM_STATES-1:0][PM_W-1:0] selected;

  assign source = start ? '0 : pm;

  always_comb begin
    logic [PM_W-1:0] spread;
    logic signed [TRUE_W-1:0] true_gap;
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int x = 0; x < 2; x++) begin
        choice[s][x] = source[predecessor(s, x)] + PM_W'(bm[branch(s, x)]);
      end
      spread = source[predecessor(s, 1)] - source[predecessor(s, 0)];
      true_gap = $signed({{(TRUE_W - PM_W) {spread[PM_W-1]}}, spread}) +
          $signed({{(TRUE_W - BM_W) {1'b0}}, bm[branch(s, 1)]}) -
          $signed({{(TRUE_W - BM_W) {1'b0}}, bm[branch(s, 0)]});
      keep_second[s] = true_gap < 0;
      selected[s] = keep_second[s] ? choice[s][1] : choice[s][0];
    end
  end

  logic step_q = 1'b0;
  logic [NUM_STATES-1:0][PM_W-1:0] selected_q;

  always_ff @(posedge clk) begin
    step_q <= step && !first;
    selected_q <= selected;
  end

  // Every state passed in the cycle before. A proof asserts one state and
  // assumes all of them one cycle earlier, which is sound because the
  // first failure of any state would fail its own proof.
  logic all_ok_q;

  always_ff @(posedge clk) begin
    all_ok_q <= first || (&state_ok);
  end

  always_comb begin
    if (!first) m_all_ok_before : assume (all_ok_q);
  end

`ifdef BRD_FORMAL_DET_ACS_ALL
  always_comb begin
    if (!first) a_all_states : assert (&state_ok);
  end
`elsif BRD_FORMAL_DET_ACS_SELECT
  // One task a direction checks every compare. It needs only the bounds of
  // the cycle before, which the assumption gives, so it is cheap.
  always_comb begin
    if (!first && step_q) a_selected : assert (pm == selected_q);
  end
`elsif BRD_FORMAL_DET_ACS_COVER
  // Both bounds are reached, and a compare keeps the second candidate
  logic widest_gap;
  logic widest_spread;

  always_comb begin
    widest_gap = 1'b0;
    widest_spread = 1'b0;
    for (int s = 0; s < NUM_STATES; s++) begin
      if ($signed(candidate_gap[s]) == GAP_LIMIT) widest_gap = 1'b1;
      if ($signed(pm[s] - pm[0]) == $signed(PM_W'(STATE_BITS * BM_MAX))) widest_spread = 1'b1;
    end
  end

  always_comb begin
    if (!first) c_widest_gap : cover (step && widest_gap);
    if (!first) c_widest_spread : cover (widest_spread);
    if (!first) c_keep_second : cover (step && !start && (|keep_second));
  end
`else
  always_comb begin
    if (!first) a_state : assert (state_ok[STATE]);
  end
`endif

endmodule
