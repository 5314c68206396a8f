// One check-node lane. The stored state of the group being read feeds the old
// C2V generator, and the row accumulator builds the state of the group being
// written from its V2C lists. When the last column is in, the finished state
// moves to its own register, which is sent to the C2V memory and feeds the new
// C2V generator for the whole output phase.
module brd_cnu_lane
  import brd_pkg::*;
(
    input  logic       clk,
    // Old C2V
    input  logic       mem_cnu_state_valid,
    input  row_state_t mem_cnu_state,
    input  logic       old_choice_en_s3,
    input  col_t       old_column_s3,
    input  logic       old_pair_en_s4,
    input  logic       old_min_en_s5,
    input  logic       old_zero_s5,
    output c2v_t       cnu_vnu_old,
    // Accumulator
    input  logic       vnu_cnu_valid,
    input  v2c_t       vnu_cnu_list,
    input  logic       acc_valid_s1,
    input  logic       acc_first_col_s1,
    input  logic       acc_last_col_s1,
    input  col_t       acc_column_s1,
    output row_state_t cnu_mem_state,
    // New C2V
    input  logic       new_choice_en_s0,
    input  col_t       new_column_s0,
    input  logic       new_pair_en_s1,
    input  logic       new_min_en_s2,
    output c2v_t       cnu_vnu_new
);

  localparam msg_t SAT = msg_t'(MSG_MAX);

  // Stored state of the group being read
  // The next group's state is written at the earliest at the end of the cycle
  // in which this group's last column is in the choice stage, so one register
  // is enough.
  row_state_t stored_state;

  always_ff @(posedge clk) begin
    if (mem_cnu_state_valid) begin
      stored_state <= mem_cnu_state;
    end
  end

  brd_cnu_gen u_old_gen (
      .clk         (clk),
      .choice_en_s0(old_choice_en_s3),
      .state_s0    (stored_state),
      .column_s0   (old_column_s3),
      .pair_en_s1  (old_pair_en_s4),
      .min_en_s2   (old_min_en_s5),
      .zero_s2     (old_zero_s5),
      .c2v_s3      (cnu_vnu_old)
  );

  // List expansion
  // Entry 0 is always (0, 0) and carries nothing for the row state.
  msg_t [NUM_DEV:1] list_value_s0;

  always_comb begin
    logic hit;
    msg_t value;
    for (int eta = 1; eta <= NUM_DEV; eta++) begin
      hit   = 1'b0;
      value = '0;
      for (int k = 1; k < N_M; k++) begin
        if (vnu_cnu_list.entry[k].eta == gf_t'(eta)) begin
          hit   = 1'b1;
          value = value | vnu_cnu_list.entry[k].value;
        end
      end
      list_value_s0[eta] = hit ? value : vnu_cnu_list.fill;
    end
  end

  msg_t [NUM_DEV:1] list_value_s1;
  gf_t list_hd_s1;

  always_ff @(posedge clk) begin
    if (vnu_cnu_valid) begin
      list_value_s1 <= list_value_s0;
      list_hd_s1 <= vnu_cnu_list.hd;
    end
  end

  // Row accumulator
  // The first column is always column 0, so starting from (MSG_MAX, 0,
  // MSG_MAX, 0) leaves (Q, 0, MSG_MAX, 0) whatever Q is, and no compare is
  // needed.
  row_state_t acc_state;
  row_state_t acc_next_s1;

  always_comb begin
    acc_next_s1 = acc_state;
    acc_next_s1.col_hd[acc_column_s1] = list_hd_s1;
    acc_next_s1.beta = acc_first_col_s1 ? list_hd_s1 : acc_state.beta ^ list_hd_s1;
    for (int e = 1; e <= NUM_DEV; e++) begin
      if (acc_first_col_s1) begin
        acc_next_s1.min1[e] = list_value_s1[e];
        acc_next_s1.idx1[e] = '0;
        acc_next_s1.min2[e] = SAT;
        acc_next_s1.idx2[e] = '0;
      end else if (list_value_s1[e] < acc_state.min1[e]) begin
        acc_next_s1.min1[e] = list_value_s1[e];
        acc_next_s1.idx1[e] = acc_column_s1;
        acc_next_s1.min2[e] = acc_state.min1[e];
        acc_next_s1.idx2[e] = acc_state.idx1[e];
      end else if (list_value_s1[e] < acc_state.min2[e]) begin
        acc_next_s1.min2[e] = list_value_s1[e];
        acc_next_s1.idx2[e] = acc_column_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s1) begin
      acc_state <= acc_next_s1;
    end
  end

  // Finished state, held through the output phase
  always_ff @(posedge clk) begin
    if (acc_valid_s1 && acc_last_col_s1) begin
      cnu_mem_state <= acc_next_s1;
    end
  end

  brd_cnu_gen u_new_gen (
      .clk         (clk),
      .choice_en_s0(new_choice_en_s0),
      .state_s0    (cnu_mem_state),
      .column_s0   (new_column_s0),
      .pair_en_s1  (new_pair_en_s1),
      .min_en_s2   (new_min_en_s2),
      .zero_s2     (1'b0),
      .c2v_s3      (cnu_vnu_new)
  );

endmodule
