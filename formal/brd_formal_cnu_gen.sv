// C2V saturation proof of brd_cnu_gen with free row states
module brd_formal_cnu_gen
  import brd_pkg::*;
(
    input logic       clk,
    input logic       start,
    input logic       first_iter,
    input row_state_t state,
    input col_t       column
);

  localparam int PAIRS = 7;
  localparam int TERM_W = W_M + 1;

  typedef logic [TERM_W-1:0] term_t;

  typedef struct packed {
    term_t [NUM_DEV:1]            first;
    term_t [NUM_DEV:1][PAIRS-1:0] pair;
  } terms_t;

  // Stage enables as brd_cnu drives them. In the first iteration only the
  // last stage runs, and it loads zero.
  logic choice_en;
  logic pair_en = 1'b0;
  logic start_s1 = 1'b0;
  logic min_en = 1'b0;
  logic out_valid = 1'b0;
  logic [3:1] zero_pipe;

  assign choice_en = start && !first_iter;

  always_ff @(posedge clk) begin
    pair_en   <= choice_en;
    start_s1  <= start;
    min_en    <= start_s1;
    out_valid <= min_en;
  end

  c2v_t c2v;

  brd_cnu_gen u_gen (
      .clk         (clk),
      .choice_en_s0(choice_en),
      .state_s0    (state),
      .column_s0   (column),
      .pair_en_s1  (pair_en),
      .min_en_s2   (min_en),
      .zero_s2     (zero_pipe[2]),
      .c2v_s3      (c2v)
  );

  // First iteration flag of each message beside the pipeline
  always_ff @(posedge clk) begin
    zero_pipe <= {zero_pipe[2:1], first_iter};
  end

  // Terms of the check-node rule at full width, before saturation
  function automatic terms_t terms_of(input row_state_t row, input col_t out_column);
    terms_t terms;
    term_t [NUM_DEV:1] second;
    col_t [NUM_DEV:1] first_col;
    logic [NUM_DEV:1] second_ok;
    for (int e = 1; e <= NUM_DEV; e++) begin
      second[e] = term_t'(row.min2[e]);
      if (row.idx1[e] != out_column) begin
        terms.first[e] = term_t'(row.min1[e]);
        first_col[e] = row.idx1[e];
        second_ok[e] = row.idx2[e] != out_column;
      end else begin
        terms.first[e] = term_t'(row.min2[e]);
        first_col[e] = row.idx2[e];
        second_ok[e] = 1'b0;
      end
    end
    for (int eta = 1; eta <= NUM_DEV; eta++) begin
      int count;
      count = 0;
      for (int low = 1; low < Q; low++) begin
        int high;
        high = low ^ eta;
        if (low < high) begin
          if (first_col[low] != first_col[high]) begin
            terms.pair[eta][count] = terms.first[low] + terms.first[high];
          end else begin
            terms.pair[eta][count] = term_t'(MSG_MAX);
            if (second_ok[low]) begin
              terms.pair[eta][count] = second[low] + terms.first[high];
            end
            if (second_ok[high] && second[high] + terms.first[low] < terms.pair[eta][count]) begin
              terms.pair[eta][count] = second[high] + terms.first[low];
            end
          end
          count++;
        end
      end
    end
    return terms;
  endfunction

  function automatic msg_t saturated(input term_t term);
    return (int'(term) > MSG_MAX) ? msg_t'(MSG_MAX) : msg_t'(term);
  endfunction

  // Terms and hard decision of each message beside the pipeline, computed
  // once so that every stage compares against the same terms
  terms_t [3:1] terms_pipe;
  gf_t [3:1] hd_pipe;
  gf_t [(1 << COL_W)-1:0] column_hd;

  assign column_hd = $bits(column_hd)'(state.col_hd);

  always_ff @(posedge clk) begin
    terms_pipe <= {terms_pipe[2:1], terms_of(state, column)};
    hd_pipe    <= {hd_pipe[2:1], state.beta ^ column_hd[column]};
  end

  terms_t pair_terms;
  terms_t out_terms;

  assign pair_terms = terms_pipe[2];
  assign out_terms  = terms_pipe[3];

  // Pair stage lemma: the stage holds the saturated terms of its message. The
  // stage task proves it and the output task assumes it.
`ifdef BRD_FORMAL_CNU_STAGE
  `define BRD_STAGE_LEMMA assert
`else
  `define BRD_STAGE_LEMMA assume
`endif

  for (genvar eta = 1; eta <= NUM_DEV; eta++) begin : gen_stage
    always_comb begin
      if (min_en && !zero_pipe[2]) begin
        l_stage_first : `BRD_STAGE_LEMMA (term_t'(u_gen.first_s2[eta]) == pair_terms.first[eta]);
      end
    end

    for (genvar p = 0; p < PAIRS; p++) begin : gen_pair
      always_comb begin
        if (min_en && !zero_pipe[2]) begin
          l_stage_pair : `BRD_STAGE_LEMMA (u_gen.pair_s2[eta][p] == saturated(pair_terms.pair[eta][p]));
        end
      end
    end
  end

  // Hard decision, in the stage task for its depth
`ifdef BRD_FORMAL_CNU_STAGE
  always_comb begin
    if (out_valid && !zero_pipe[3]) begin
      a_c2v_hd : assert (c2v.hd == hd_pipe[3]);
    end
  end
`endif

  // Every value is the saturated minimum of its terms
`ifndef BRD_FORMAL_CNU_STAGE
  for (genvar eta = 1; eta <= NUM_DEV; eta++) begin : gen_eta
    term_t value;
    logic below_terms;
    logic is_a_term;

    assign value = term_t'(c2v.rel[eta]);

    always_comb begin
      below_terms = value <= out_terms.first[eta];
      is_a_term = value == term_t'(MSG_MAX) || value == out_terms.first[eta];
      for (int p = 0; p < PAIRS; p++) begin
        if (value > out_terms.pair[eta][p]) below_terms = 1'b0;
        if (value == out_terms.pair[eta][p]) is_a_term = 1'b1;
      end
    end

    always_comb begin
      if (out_valid) begin
        a_c2v_in_range : assert (int'(c2v.rel[eta]) <= MSG_MAX);
        if (!zero_pipe[3]) begin
          a_c2v_minimum : assert (below_terms);
          a_c2v_term : assert (is_a_term);
        end
      end
    end
  end

  always_comb begin
    if (out_valid && zero_pipe[3]) a_c2v_zero : assert (c2v == '0);
  end

`endif

  // Reachability
  always_comb begin
    if (out_valid && !zero_pipe[3]) begin
      c_saturated : cover (c2v.rel[1] == msg_t'(MSG_MAX) && out_terms.pair[1][0] > term_t'(MSG_MAX));
      c_pair_wins : cover (term_t'(c2v.rel[3]) < out_terms.first[3]);
    end
  end

endmodule
