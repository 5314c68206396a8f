// One radix-2 step of the state metric recursion a cycle. Each new metric is
// the better of two candidates, a state metric plus a branch metric, in PM_W-bit
// modulo arithmetic. The compare reads the wrapped difference of the candidates
// as a signed number, which is exact while candidates stay within half the
// range, so the recursion needs no normalization. BACKWARD runs the trellis in
// reverse time.
module brd_det_acs
  import brd_det_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic                              step,
    input  logic [NUM_BRANCHES-1:0][BM_W-1:0] bm,
    output logic [  NUM_STATES-1:0][PM_W-1:0] pm
);

  localparam int HALF_STATES = NUM_STATES / 2;

  // Add, compare, select
  // A start together with a step takes the step from all-zero metrics, so
  // a new window needs no cycle of its own in the recursion.
  logic [NUM_STATES-1:0][PM_W-1:0] pm_source;
  logic [NUM_STATES-1:0][PM_W-1:0] pm_next;

  assign pm_source = start ? '0 : pm;

  for (genvar s = 0; s < NUM_STATES; s++) begin : gen_state
    // Forward: state b*8 + t from states 2t + x over branch b*16 + 2t + x.
    // Backward: state s from states x*8 + s/2 over branch x*16 + s.
    localparam int FORWARD_BASE = (s / HALF_STATES) * NUM_STATES + 2 * (s % HALF_STATES);
    localparam int PRED0 = BACKWARD ? s / 2 : 2 * (s % HALF_STATES);
    localparam int PRED1 = BACKWARD ? HALF_STATES + s / 2 : 2 * (s % HALF_STATES) + 1;
    localparam int BRANCH0 = BACKWARD ? s : FORWARD_BASE;
    localparam int BRANCH1 = BACKWARD ? NUM_STATES + s : FORWARD_BASE + 1;

    logic [PM_W-1:0] candidate0;
    logic [PM_W-1:0] candidate1;
    logic [PM_W-1:0] difference;

    assign candidate0 = pm_source[PRED0] + PM_W'(bm[BRANCH0]);
    assign candidate1 = pm_source[PRED1] + PM_W'(bm[BRANCH1]);
    assign difference = candidate1 - candidate0;
    assign pm_next[s] = difference[PM_W-1] ? candidate1 : candidate0;
  end

  // State metrics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm <= '0;
    end else if (step) begin
      pm <= pm_next;
    end else if (start) begin
      pm <= '0;
    end
  end

endmodule
