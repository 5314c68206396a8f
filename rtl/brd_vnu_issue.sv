// Issue side of one lane: the V2C list of an edge from its APP word
//
// We take the old C2V out of the APP word, normalize the result to a zero
// minimum and hand it to the extrinsic buffer as T. Its copy saturated to
// MSG_MAX moves to the check domain, where the N_M smallest entries by
// (value, field element) make the list and the last of them sets the fill.
// Stage 1 registers the inputs beside the coefficient lookups, and stage 2
// joins the coefficient factors.
module brd_vnu_issue
  import brd_pkg::*, brd_gf_pkg::*;
(
    input  logic                        clk,
    input  logic      [LAT_VNU_ISSUE:1] stage_valid,
    input  app_word_t                   app,
    input  gf_t                         channel_hd,
    input  logic                        old_valid,
    input  c2v_t                        old_c2v,
    input  logic                        channel_src_s2,
    input  gf_t                         lane_factor_s2,
    input  gf_t                         group_factor_s2,
    input  msg_t                        offset,
    output ext_word_t                   ext_word_s7,
    output v2c_t                        list_q
);

  typedef logic [W_APP:0] wide_t;

  function automatic wide_t smaller(input wide_t left, input wide_t right);
    return (right < left) ? right : left;
  endfunction

  // Input registers
  app_word_t app_s2;
  gf_t channel_hd_s2;
  c2v_t old_c2v_s2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      app_s2        <= app;
      channel_hd_s2 <= channel_hd;
    end
  end

  always_ff @(posedge clk) begin
    if (old_valid) begin
      old_c2v_s2 <= old_c2v;
    end
  end

  // Old hard decision and coefficient
  gf_t app_hd;
  app_word_t app_s3;
  c2v_t old_c2v_s3;
  gf_t hd_old_s3;
  gf_t coef_s3;

  always_comb begin
    app_hd = '0;
    for (int x = Q - 1; x >= 0; x--) begin
      if (app_s2[x] == '0) begin
        app_hd = gf_t'(x);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      app_s3     <= app_s2;
      old_c2v_s3 <= old_c2v_s2;
      hd_old_s3  <= channel_src_s2 ? channel_hd_s2 : app_hd;
      coef_s3    <= gf_mul(lane_factor_s2, group_factor_s2);
    end
  end

  // Old C2V in the variable domain
  msg_t [Q-1:0] old_var;
  app_word_t app_s4;
  msg_t [Q-1:0] old_var_s4;
  gf_t hd_old_s4;
  gf_t coef_inv_s4;

  brd_vnu_expand u_old_expand (
      .message(old_c2v_s3),
      .coef   (coef_s3),
      .value  (old_var)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      app_s4      <= app_s3;
      old_var_s4  <= old_var;
      hd_old_s4   <= hd_old_s3;
      coef_inv_s4 <= GF_INV[coef_s3];
    end
  end

  // Difference and first minimum level
  // Adding the complement of Cvar gives A - Cvar + MSG_MAX, which is never
  // negative. The bias cancels when the minimum is subtracted.
  wide_t [Q-1:0] difference;
  wide_t [Q/2-1:0] pair_min;
  wide_t [Q-1:0] difference_s5;
  wide_t [Q/2-1:0] pair_min_s5;
  gf_t hd_old_s5;
  gf_t coef_inv_s5;

  always_comb begin
    for (int x = 0; x < Q; x++) begin
      msg_t complement;
      complement = ~old_var_s4[x];
      difference[x] = wide_t'(app_s4[x]) + wide_t'(complement);
    end
    for (int pair = 0; pair < Q / 2; pair++) begin
      pair_min[pair] = smaller(difference[2*pair], difference[2*pair+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      difference_s5 <= difference;
      pair_min_s5   <= pair_min;
      hd_old_s5     <= hd_old_s4;
      coef_inv_s5   <= coef_inv_s4;
    end
  end

  // Remaining minimum levels
  wide_t minimum;
  wide_t [Q-1:0] difference_s6;
  wide_t minimum_s6;
  gf_t hd_old_s6;
  gf_t coef_inv_s6;

  assign minimum = smaller(
      smaller(
          smaller(pair_min_s5[0], pair_min_s5[1]), smaller(pair_min_s5[2], pair_min_s5[3])
      ),
      smaller(
          smaller(pair_min_s5[4], pair_min_s5[5]), smaller(pair_min_s5[6], pair_min_s5[7]))
  );

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      difference_s6 <= difference_s5;
      minimum_s6    <= minimum;
      hd_old_s6     <= hd_old_s5;
      coef_inv_s6   <= coef_inv_s5;
    end
  end

  // Normalize and saturate
  app_word_t extrinsic;
  msg_t [Q-1:0] var_msg;
  msg_t [Q-1:0] var_msg_s7;
  gf_t coef_inv_s7;

  always_comb begin
    for (int x = 0; x < Q; x++) begin
      wide_t excess;
      excess = difference_s6[x] - minimum_s6;
      extrinsic[x] = excess[W_APP] ? app_t'(APP_MAX) : excess[W_APP-1:0];
      var_msg[x] = (|excess[W_APP:W_M]) ? msg_t'(MSG_MAX) : excess[W_M-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      ext_word_s7.t      <= extrinsic;
      ext_word_s7.hd_old <= hd_old_s6;
      var_msg_s7         <= var_msg;
      coef_inv_s7        <= coef_inv_s6;
    end
  end

  // Check domain
  msg_t [Q-1:0] check_msg;
  msg_t [Q-1:0] check_msg_s8;

  always_comb begin
    for (int y = 0; y < Q; y++) begin
      check_msg[y] = var_msg_s7[gf_mul(coef_inv_s7, gf_t'(y))];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      check_msg_s8 <= check_msg;
    end
  end

  // Truncation
  gf_t  [N_M-1:0] slot_element_s11;
  msg_t [N_M-1:1] slot_value_s11;

  brd_vnu_sort u_sort (
      .clk           (clk),
      .compare_valid (stage_valid[8]),
      .rank_valid    (stage_valid[9]),
      .select_valid  (stage_valid[10]),
      .value         (check_msg_s8),
      .slot_element_q(slot_element_s11),
      .slot_value_q  (slot_value_s11)
  );

  // List and fill
  // Entry 0 is the constant (0, 0) and is left out of the register.
  logic [W_M:0] fill_sum;
  v2c_entry_t [N_M-1:1] kept;
  msg_t fill;
  v2c_entry_t [N_M-1:1] kept_q;
  msg_t fill_q;
  gf_t hd_q;

  always_comb begin
    fill_sum = {1'b0, slot_value_s11[N_M-1]} + {1'b0, offset};
    fill = fill_sum[W_M] ? msg_t'(MSG_MAX) : fill_sum[W_M-1:0];
    for (int slot = 1; slot < N_M; slot++) begin
      kept[slot].eta   = slot_element_s11[slot] ^ slot_element_s11[0];
      kept[slot].value = slot_value_s11[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      kept_q <= kept;
      fill_q <= fill;
      hd_q   <= slot_element_s11[0];
    end
  end

  always_comb begin
    list_q = '0;
    list_q.entry[N_M-1:1] = kept_q;
    list_q.fill = fill_q;
    list_q.hd = hd_q;
  end

endmodule
