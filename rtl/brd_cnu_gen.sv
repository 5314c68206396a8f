// C2V generator of one check-node lane. Stage one picks the first and second
// choice of every deviation for the output column and marks the pairs whose
// first choices come from one column. Stage two forms the 105 pair terms and
// stage three takes, for every deviation, the minimum of its one-deviation
// term and its seven pairs. No value of the output column itself is ever used.
module brd_cnu_gen
  import brd_pkg::*;
(
    input  logic       clk,
    input  logic       choice_en_s0,
    input  row_state_t state_s0,
    input  col_t       column_s0,
    input  logic       pair_en_s1,
    input  logic       min_en_s2,
    input  logic       zero_s2,
    output c2v_t       c2v_s3
);

  localparam int PAIRS = 7;
  localparam int SUM_W = W_M + 1;
  localparam msg_t SAT = msg_t'(MSG_MAX);

  // Lower deviation of pair number index of deviation eta
  function automatic int pair_low(input int eta, input int index);
    int count;
    int low;
    count = 0;
    low   = 0;
    for (int e = 1; e < Q; e++) begin
      if (e < (e ^ eta)) begin
        if (count == index) low = e;
        count++;
      end
    end
    return low;
  endfunction

  function automatic msg_t smaller(input msg_t a, input msg_t b);
    return (b < a) ? b : a;
  endfunction

  // Choices of the output column
  msg_t [NUM_DEV:1] first_s0;
  col_t [NUM_DEV:1] first_col_s0;
  logic [NUM_DEV:1] second_ok_s0;
  logic [NUM_DEV:1][PAIRS-1:0] same_s0;
  gf_t hd_s0;

  always_comb begin
    for (int e = 1; e <= NUM_DEV; e++) begin
      if (state_s0.idx1[e] != column_s0) begin
        first_s0[e] = state_s0.min1[e];
        first_col_s0[e] = state_s0.idx1[e];
        second_ok_s0[e] = state_s0.idx2[e] != column_s0;
      end else begin
        first_s0[e] = state_s0.min2[e];
        first_col_s0[e] = state_s0.idx2[e];
        second_ok_s0[e] = 1'b0;
      end
    end
  end

  // The hard decisions are padded to a power of two so that the read is
  // defined for every index, although columns past NB_COLS never occur.
  gf_t [(1 << COL_W)-1:0] col_hd_s0;

  assign col_hd_s0 = $bits(col_hd_s0)'(state_s0.col_hd);
  assign hd_s0 = state_s0.beta ^ col_hd_s0[column_s0];

  // Stage one registers
  msg_t [NUM_DEV:1] first_s1;
  msg_t [NUM_DEV:1] second_s1;
  logic [NUM_DEV:1] second_ok_s1;
  logic [NUM_DEV:1][PAIRS-1:0] same_s1;
  gf_t hd_s1;

  always_ff @(posedge clk) begin
    if (choice_en_s0) begin
      first_s1 <= first_s0;
      second_s1 <= state_s0.min2;
      second_ok_s1 <= second_ok_s0;
      same_s1 <= same_s0;
      hd_s1 <= hd_s0;
    end
  end

  // Pair terms
  msg_t [NUM_DEV:1][PAIRS-1:0] pair_s1;

  for (genvar eta = 1; eta <= NUM_DEV; eta++) begin : gen_eta
    for (genvar p = 0; p < PAIRS; p++) begin : gen_pair
      localparam int LOW = pair_low(eta, p);
      localparam int HIGH = LOW ^ eta;

      logic same;
      logic ok_a;
      logic ok_b;
      logic [SUM_W-1:0] sum_a;
      logic [SUM_W-1:0] sum_b;
      msg_t sat_a;
      msg_t sat_b;

      assign same_s0[eta][p] = first_col_s0[LOW] == first_col_s0[HIGH];

      // First choices from one column cannot both be used, so one side takes
      // its second choice. A missing term counts as saturated.
      assign same = same_s1[eta][p];
      assign ok_a = !same || second_ok_s1[LOW];
      assign ok_b = same && second_ok_s1[HIGH];
      assign sum_a = SUM_W'(same ? second_s1[LOW] : first_s1[LOW]) + SUM_W'(first_s1[HIGH]);
      assign sum_b = SUM_W'(first_s1[LOW]) + SUM_W'(second_s1[HIGH]);
      assign sat_a = (!ok_a || sum_a[W_M]) ? SAT : sum_a[W_M-1:0];
      assign sat_b = (!ok_b || sum_b[W_M]) ? SAT : sum_b[W_M-1:0];
      assign pair_s1[eta][p] = smaller(sat_a, sat_b);
    end
  end

  // Stage two registers
  msg_t [NUM_DEV:1] first_s2;
  msg_t [NUM_DEV:1][PAIRS-1:0] pair_s2;
  gf_t hd_s2;

  always_ff @(posedge clk) begin
    if (pair_en_s1) begin
      first_s2 <= first_s1;
      pair_s2 <= pair_s1;
      hd_s2 <= hd_s1;
    end
  end

  // Minimum of eight, three levels
  c2v_t c2v_s2;

  always_comb begin
    msg_t [3:0] level1;
    msg_t [1:0] level2;
    c2v_s2.hd = hd_s2;
    for (int eta = 1; eta <= NUM_DEV; eta++) begin
      level1[0] = smaller(first_s2[eta], pair_s2[eta][0]);
      level1[1] = smaller(pair_s2[eta][1], pair_s2[eta][2]);
      level1[2] = smaller(pair_s2[eta][3], pair_s2[eta][4]);
      level1[3] = smaller(pair_s2[eta][5], pair_s2[eta][6]);
      level2[0] = smaller(level1[0], level1[1]);
      level2[1] = smaller(level1[2], level1[3]);
      c2v_s2.rel[eta] = smaller(level2[0], level2[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (min_en_s2) begin
      c2v_s3 <= zero_s2 ? '0 : c2v_s2;
    end
  end

endmodule
