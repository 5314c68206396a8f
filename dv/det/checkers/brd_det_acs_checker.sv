// Assertions and cover points of brd_det_acs
module brd_det_acs_checker
  import brd_det_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              step,
    input logic [NUM_BRANCHES-1:0][BM_W-1:0] bm,
    input logic [  NUM_STATES-1:0][PM_W-1:0] pm
);

  localparam int HALF_STATES = NUM_STATES / 2;
  localparam int CANDIDATE_BOUND = 5 * BM_MAX;
  localparam int SPREAD_BOUND = 4 * BM_MAX;
  localparam int SPREAD_COVER = 3 * BM_MAX;

  // Trellis of the unit
  function automatic int predecessor(input int s, input int x);
    return BACKWARD ? x * HALF_STATES + s / 2 : 2 * (s % HALF_STATES) + x;
  endfunction

  function automatic int branch(input int s, input int x);
    return BACKWARD ? x * NUM_STATES + s : (s / HALF_STATES) * NUM_STATES + 2 * (s % HALF_STATES) + x;
  endfunction

  // Wrapped difference read as signed
  function automatic int wrapped(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    logic [PM_W-1:0] difference;
    difference = a - b;
    return int'($signed(difference));
  endfunction

  // Widest compare and state spread
  int candidate_gap;
  int spread;

  always_comb begin
    logic [PM_W-1:0] candidate0;
    logic [PM_W-1:0] candidate1;
    int gap;
    candidate_gap = 0;
    spread = 0;
    for (int s = 0; s < NUM_STATES; s++) begin
      candidate0 = pm[predecessor(s, 0)] + PM_W'(bm[branch(s, 0)]);
      candidate1 = pm[predecessor(s, 1)] + PM_W'(bm[branch(s, 1)]);
      gap = wrapped(candidate1, candidate0);
      if (gap < 0) gap = -gap;
      if (gap > candidate_gap) candidate_gap = gap;
      for (int u = 0; u < NUM_STATES; u++) begin
        if (wrapped(pm[s], pm[u]) > spread) spread = wrapped(pm[s], pm[u]);
      end
    end
  end

  // Metrics are defined from the first start after reset
  logic started;
  logic checks_off;

  assign checks_off = !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  a_candidate_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      started && step && !start |-> candidate_gap <= CANDIDATE_BOUND);

  a_spread_bound :
  assert property (@(posedge clk) disable iff (checks_off) started |-> spread <= SPREAD_BOUND);

  // Each compare keeps the candidate that a compare of the metrics unwrapped
  // around its first predecessor keeps, which is exact within the bounds
  logic [NUM_STATES-1:0][PM_W-1:0] selected;

  always_comb begin
    logic [PM_W-1:0] source0;
    logic [PM_W-1:0] source1;
    int true_gap;
    for (int s = 0; s < NUM_STATES; s++) begin
      source0 = start ? '0 : pm[predecessor(s, 0)];
      source1 = start ? '0 : pm[predecessor(s, 1)];
      true_gap = wrapped(source1, source0) + int'(bm[branch(s, 1)]) - int'(bm[branch(s, 0)]);
      selected[s] = (true_gap < 0) ? source1 + PM_W'(bm[branch(s, 1)]) :
          source0 + PM_W'(bm[branch(s, 0)]);
    end
  end

  a_selection :
  assert property (@(posedge clk) disable iff (checks_off)
      (started || start) && step |=> pm == $past(selected));

  c_spread_high :
  cover property (@(posedge clk) disable iff (checks_off) started && spread >= SPREAD_COVER);

  logic bm_at_max;

  always_comb begin
    bm_at_max = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (bm[b] == BM_W'(BM_MAX)) bm_at_max = 1'b1;
    end
  end

  c_branch_metric_saturated :
  cover property (@(posedge clk) disable iff (checks_off) started && step && bm_at_max);

  // Metrics only grow between starts, so a top bit that falls marks a wrap
  c_metric_wrap :
  cover property (@(posedge clk) disable iff (checks_off)
      started && step && !start && pm[0][PM_W-1] ##1 !pm[0][PM_W-1]);

endmodule
