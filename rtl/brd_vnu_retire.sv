// Retire side of one lane: the new APP word of an edge
//
// The new C2V, expanded to the variable domain, is added to the stored T. We
// subtract the minimum of the sum and saturate to APP_MAX. The minimum tree
// also carries the position of the minimum, lowest element on ties, which is
// the new hard decision because only the minimum normalizes to zero.
module brd_vnu_retire
  import brd_pkg::*;
(
    input  logic                         clk,
    input  logic      [LAT_VNU_RETIRE:1] stage_valid,
    input  c2v_t                         new_c2v,
    input  gf_t                          lane_factor_s2,
    input  gf_t                          group_factor_s2,
    input  ext_word_t                    ext_word_s2,
    output app_word_t                    app_q,
    output gf_t                          hd_old_q,
    output gf_t                          hd_new_q
);

  localparam int PAIRS = Q / 2;

  typedef logic [W_APP:0] wide_t;

  typedef struct packed {
    wide_t value;
    gf_t   index;
  } candidate_t;

  // Right wins only when strictly smaller, so ties keep the lower element
  function automatic candidate_t smaller(input candidate_t left, input candidate_t right);
    return (right.value < left.value) ? right : left;
  endfunction

  // Input register
  c2v_t new_c2v_s2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      new_c2v_s2 <= new_c2v;
    end
  end

  // New C2V in the variable domain
  gf_t coef;
  msg_t [Q-1:0] new_var;
  msg_t [Q-1:0] new_var_s3;
  ext_word_t ext_word_s3;

  assign coef = gf_mul(lane_factor_s2, group_factor_s2);

  brd_vnu_expand u_new_expand (
      .message(new_c2v_s2),
      .coef   (coef),
      .value  (new_var)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      new_var_s3  <= new_var;
      ext_word_s3 <= ext_word_s2;
    end
  end

  // Sum and first minimum level
  wide_t [Q-1:0] sum;
  wide_t [PAIRS-1:0] pair_min;
  logic [PAIRS-1:0] pair_odd;
  wide_t [Q-1:0] sum_s4;
  wide_t [PAIRS-1:0] pair_min_s4;
  logic [PAIRS-1:0] pair_odd_s4;
  gf_t hd_old_s4;

  always_comb begin
    for (int x = 0; x < Q; x++) begin
      sum[x] = wide_t'(ext_word_s3.t[x]) + wide_t'(new_var_s3[x]);
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_odd[pair] = sum[2*pair+1] < sum[2*pair];
      pair_min[pair] = pair_odd[pair] ? sum[2*pair+1] : sum[2*pair];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      sum_s4      <= sum;
      pair_min_s4 <= pair_min;
      pair_odd_s4 <= pair_odd;
      hd_old_s4   <= ext_word_s3.hd_old;
    end
  end

  // Remaining minimum levels
  candidate_t [PAIRS-1:0] pair_candidate;
  candidate_t minimum;
  wide_t [Q-1:0] sum_s5;
  candidate_t minimum_s5;
  gf_t hd_old_s5;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_candidate[pair].value = pair_min_s4[pair];
      pair_candidate[pair].index = gf_t'(2 * pair) | gf_t'(pair_odd_s4[pair]);
    end
  end

  assign minimum = smaller(
      smaller(
          smaller(
              pair_candidate[0], pair_candidate[1]
          ),
          smaller(
              pair_candidate[2], pair_candidate[3])
      ),
      smaller(
          smaller(
              pair_candidate[4], pair_candidate[5]
          ),
          smaller(
              pair_candidate[6], pair_candidate[7]))
  );

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      sum_s5     <= sum_s4;
      minimum_s5 <= minimum;
      hd_old_s5  <= hd_old_s4;
    end
  end

  // Normalize and saturate
  app_word_t app;

  always_comb begin
    for (int x = 0; x < Q; x++) begin
      wide_t excess;
      excess = sum_s5[x] - minimum_s5.value;
      app[x] = excess[W_APP] ? app_t'(APP_MAX) : excess[W_APP-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      app_q    <= app;
      hd_old_q <= hd_old_s5;
      hd_new_q <= minimum_s5.index;
    end
  end

endmodule
