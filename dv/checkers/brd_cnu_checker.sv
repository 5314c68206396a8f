// Assertions and cover points of brd_cnu
module brd_cnu_checker
  import brd_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sched_cmd_valid,
    input issue_cmd_t         sched_cmd,
    input logic               mem_cnu_state_valid,
    input logic               cnu_vnu_old_valid,
    input c2v_t       [P-1:0] cnu_vnu_old,
    input logic               vnu_cnu_valid,
    input issue_cmd_t         vnu_cnu_cmd,
    input v2c_t       [P-1:0] vnu_cnu_list,
    input logic               cnu_vnu_new_valid,
    input issue_cmd_t         cnu_vnu_new_ctx,
    input c2v_t       [P-1:0] cnu_vnu_new,
    input logic               cnu_mem_state_valid,
    input layer_t             cnu_mem_state_layer,
    input group_t             cnu_mem_state_group,
    input row_state_t [P-1:0] cnu_mem_state,
    input logic               acc_finish_s1,
    input logic               phase_active,
    input col_t               phase_column
);

  localparam int STATE_DELAY = LAT_CMD_TO_RAM + 1;
  localparam int CHOICE_DELAY = LAT_CMD_TO_RAM + 2;
  localparam int FINISH_DELAY = 2;
  localparam int SCHED_DEPTH = LAT_ISSUE_DATA;
  localparam int LIST_DEPTH = LAT_CNU_LAST_TO_NEW;
  localparam int NEW_RULE_DEPTH = 3;
  localparam col_t LAST_COLUMN = col_t'(NB_COLS - 1);

  typedef struct packed {
    seq_t      seq;
    layer_t    layer;
    group_t    group;
    buf_t      buffer;
    ext_bank_t ext_bank;
    logic      first_iter;
    logic      channel_src;
  } group_fields_t;

  typedef struct packed {
    logic different;
    logic two_seconds;
    logic one_second;
    logic no_second;
    logic own_min1;
  } pair_cases_t;

  // Helpers
  // Column and column flags change within a group and are left out on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_fields_t group_fields(input issue_cmd_t cmd);
    group_fields_t fields;
    fields.seq = cmd.seq;
    fields.layer = cmd.layer;
    fields.group = cmd.group;
    fields.buffer = cmd.buffer;
    fields.ext_bank = cmd.ext_bank;
    fields.first_iter = cmd.first_iter;
    fields.channel_src = cmd.channel_src;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic states_ordered(input row_state_t [P-1:0] state);
    logic result;
    result = 1'b1;
    for (int lane = 0; lane < P; lane++) begin
      for (int e = 1; e <= NUM_DEV; e++) begin
        if (state[lane].min1[e] > state[lane].min2[e]) result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic messages_in_range(input c2v_t [P-1:0] message);
    logic result;
    result = !$isunknown(message);
    for (int lane = 0; lane < P; lane++) begin
      for (int e = 1; e <= NUM_DEV; e++) begin
        if (int'(message[lane].rel[e]) > MSG_MAX) result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic lists_well_formed(input v2c_t [P-1:0] list);
    logic result;
    logic [Q-1:0] seen;
    result = !$isunknown(list);
    for (int lane = 0; lane < P; lane++) begin
      seen = '0;
      if (list[lane].entry[0] != '0) result = 1'b0;
      for (int k = 1; k < N_M; k++) begin
        if (list[lane].entry[k].eta == '0 || seen[list[lane].entry[k].eta]) result = 1'b0;
        seen[list[lane].entry[k].eta] = 1'b1;
        if (list[lane].entry[k].value < list[lane].entry[k-1].value) result = 1'b0;
      end
      if (list[lane].fill < list[lane].entry[N_M-1].value) result = 1'b0;
    end
    return result;
  endfunction

  function automatic pair_cases_t pair_cases(input row_state_t [P-1:0] state, input col_t column);
    pair_cases_t cases;
    col_t [NUM_DEV:1] first_col;
    logic [NUM_DEV:1] second_ok;
    cases = '0;
    for (int lane = 0; lane < P; lane++) begin
      for (int e = 1; e <= NUM_DEV; e++) begin
        if (state[lane].idx1[e] != column) begin
          first_col[e] = state[lane].idx1[e];
          second_ok[e] = state[lane].idx2[e] != column;
        end else begin
          first_col[e] = state[lane].idx2[e];
          second_ok[e] = 1'b0;
          if (state[lane].idx2[e] != column) cases.own_min1 = 1'b1;
        end
      end
      for (int low = 1; low < NUM_DEV; low++) begin
        for (int high = low + 1; high <= NUM_DEV; high++) begin
          if (first_col[low] != first_col[high]) cases.different = 1'b1;
          else if (second_ok[low] && second_ok[high]) cases.two_seconds = 1'b1;
          else if (second_ok[low] || second_ok[high]) cases.one_second = 1'b1;
          else cases.no_second = 1'b1;
        end
      end
    end
    return cases;
  endfunction

  // C2V message of one output column by the check-node rule, with every sum
  // formed at W_M + 1 bits and saturated once
  function automatic c2v_t c2v_rule(input row_state_t state, input col_t column);
    c2v_t message;
    int first[NUM_DEV+1];
    col_t first_col[NUM_DEV+1];
    logic second_ok[NUM_DEV+1];
    gf_t [(1 << COL_W)-1:0] column_hd;
    for (int e = 1; e <= NUM_DEV; e++) begin
      if (state.idx1[e] != column) begin
        first[e] = int'(state.min1[e]);
        first_col[e] = state.idx1[e];
        second_ok[e] = state.idx2[e] != column;
      end else begin
        first[e] = int'(state.min2[e]);
        first_col[e] = state.idx2[e];
        second_ok[e] = 1'b0;
      end
    end
    for (int eta = 1; eta <= NUM_DEV; eta++) begin
      int best;
      best = (first[eta] < MSG_MAX) ? first[eta] : MSG_MAX;
      for (int low = 1; low < Q; low++) begin
        int high;
        high = low ^ eta;
        if (low < high) begin
          if (first_col[low] != first_col[high]) begin
            if (first[low] + first[high] < best) best = first[low] + first[high];
          end else begin
            if (second_ok[low] && int'(state.min2[low]) + first[high] < best) begin
              best = int'(state.min2[low]) + first[high];
            end
            if (second_ok[high] && first[low] + int'(state.min2[high]) < best) begin
              best = first[low] + int'(state.min2[high]);
            end
          end
        end
      end
      message.rel[eta] = msg_t'(best);
    end
    column_hd = $bits(column_hd)'(state.col_hd);
    message.hd = state.beta ^ column_hd[column];
    return message;
  endfunction

  // The assertions are disabled through their own net, because Verilator
  // takes a reset in disable iff for a synchronous one and flags the mix.
  logic checks_off;

  assign checks_off = !rst_n;

  // Delayed commands and lists
  logic [SCHED_DEPTH:1] sched_valid_d;
  issue_cmd_t [SCHED_DEPTH:1] sched_cmd_d;
  logic [LIST_DEPTH:1] last_valid_d;
  issue_cmd_t [LIST_DEPTH:1] last_cmd_d;
  logic new_valid_d;
  issue_cmd_t new_ctx_d;
  logic list_last;

  assign list_last = vnu_cnu_valid && vnu_cnu_cmd.last_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_d <= '0;
      last_valid_d  <= '0;
      new_valid_d   <= 1'b0;
    end else begin
      sched_valid_d <= {sched_valid_d[SCHED_DEPTH-1:1], sched_cmd_valid};
      last_valid_d  <= {last_valid_d[LIST_DEPTH-1:1], list_last};
      new_valid_d   <= cnu_vnu_new_valid;
    end
  end

  always_ff @(posedge clk) begin
    sched_cmd_d <= {sched_cmd_d[SCHED_DEPTH-1:1], sched_cmd};
    last_cmd_d  <= {last_cmd_d[LIST_DEPTH-1:1], vnu_cnu_cmd};
    new_ctx_d   <= cnu_vnu_new_ctx;
  end

  // Message checks
  logic lists_ok;
  logic old_in_range;
  logic new_in_range;
  logic state_ordered;

  assign lists_ok = lists_well_formed(vnu_cnu_list);
  assign old_in_range = messages_in_range(cnu_vnu_old);
  assign new_in_range = messages_in_range(cnu_vnu_new);
  assign state_ordered = states_ordered(cnu_mem_state);

  // Column order of the lists
  col_t list_column;
  logic list_in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_column <= '0;
    end else if (vnu_cnu_valid) begin
      list_column <= vnu_cnu_cmd.last_col ? '0 : vnu_cnu_cmd.column + col_t'(1);
    end
  end

  assign list_in_order = vnu_cnu_cmd.column == list_column
      && vnu_cnu_cmd.first_col == (vnu_cnu_cmd.column == '0)
      && vnu_cnu_cmd.last_col == (vnu_cnu_cmd.column == LAST_COLUMN);

  a_list_order :
  assert property (@(posedge clk) disable iff (checks_off) vnu_cnu_valid |-> list_in_order);

  a_list_form :
  assert property (@(posedge clk) disable iff (checks_off) vnu_cnu_valid |-> lists_ok);

  // Stored state read and held for its own group
  issue_cmd_t read_cmd;
  issue_cmd_t choice_cmd;
  logic state_wanted;
  logic stored_loaded;
  group_fields_t stored_fields;
  logic stored_needed;
  logic stored_matches;

  assign read_cmd = sched_cmd_d[STATE_DELAY];
  assign choice_cmd = sched_cmd_d[CHOICE_DELAY];
  assign state_wanted = sched_valid_d[STATE_DELAY] && read_cmd.first_col && !read_cmd.first_iter;
  assign stored_needed = sched_valid_d[CHOICE_DELAY] && !choice_cmd.first_iter;
  assign stored_matches = stored_loaded && stored_fields == group_fields(choice_cmd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_loaded <= 1'b0;
    end else if (mem_cnu_state_valid) begin
      stored_loaded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_cnu_state_valid) begin
      stored_fields <= group_fields(read_cmd);
    end
  end

  a_state_read :
  assert property (@(posedge clk) disable iff (checks_off) mem_cnu_state_valid == state_wanted);

  a_state_held :
  assert property (@(posedge clk) disable iff (checks_off) stored_needed |-> stored_matches);

  // Old C2V
  logic old_first_iter;

  assign old_first_iter = sched_cmd_d[LAT_ISSUE_DATA].first_iter;

  a_old_latency :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_old_valid == sched_valid_d[LAT_ISSUE_DATA]);

  a_old_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_old_valid && old_first_iter |-> cnu_vnu_old == '0);

  a_old_range :
  assert property (@(posedge clk) disable iff (checks_off) cnu_vnu_old_valid |-> old_in_range);

  // Finished state
  logic finish_matches;

  assign finish_matches = cnu_mem_state_layer == last_cmd_d[FINISH_DELAY].layer
      && cnu_mem_state_group == last_cmd_d[FINISH_DELAY].group;

  a_state_written :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_mem_state_valid == last_valid_d[FINISH_DELAY]);

  a_state_target :
  assert property (@(posedge clk) disable iff (checks_off) cnu_mem_state_valid |-> finish_matches);

  a_state_min_order :
  assert property (@(posedge clk) disable iff (checks_off) cnu_mem_state_valid |-> state_ordered);

  // Output phases
  group_fields_t new_fields;
  group_fields_t phase_fields;
  group_fields_t previous_fields;
  col_t next_column;
  logic new_starts;
  logic new_follows;

  assign new_fields = group_fields(cnu_vnu_new_ctx);
  assign phase_fields = group_fields(last_cmd_d[LAT_CNU_LAST_TO_NEW]);
  assign previous_fields = group_fields(new_ctx_d);
  assign next_column = new_ctx_d.column + col_t'(1);
  assign new_starts = cnu_vnu_new_valid && cnu_vnu_new_ctx.first_col && new_fields == phase_fields;
  assign new_follows = cnu_vnu_new_valid && cnu_vnu_new_ctx.column == next_column
      && new_fields == previous_fields;

  a_phase_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
    list_last |=> !list_last [* (NB_COLS - 1)]);

  a_phase_free :
  assert property (@(posedge clk) disable iff (checks_off)
    acc_finish_s1 |-> !phase_active || phase_column == LAST_COLUMN);

  a_new_latency :
  assert property (@(posedge clk) disable iff (checks_off)
    last_valid_d[LAT_CNU_LAST_TO_NEW] |-> new_starts);

  a_new_start :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_new_valid && !new_valid_d |-> cnu_vnu_new_ctx.first_col);

  a_new_run :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_new_valid && cnu_vnu_new_ctx.first_col |-> cnu_vnu_new_valid [* NB_COLS]);

  a_new_step :
  assert property (@(posedge clk) disable iff (checks_off)
    new_valid_d && !new_ctx_d.last_col |-> new_follows);

  a_new_end :
  assert property (@(posedge clk) disable iff (checks_off)
    new_valid_d && new_ctx_d.last_col |-> !cnu_vnu_new_valid || cnu_vnu_new_ctx.first_col);

  a_new_flags :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_new_valid |-> cnu_vnu_new_ctx.first_col == (cnu_vnu_new_ctx.column == '0)
        && cnu_vnu_new_ctx.last_col == (cnu_vnu_new_ctx.column == LAST_COLUMN));

  a_new_range :
  assert property (@(posedge clk) disable iff (checks_off) cnu_vnu_new_valid |-> new_in_range);

  // New C2V against the rule, three cycles after its column is in the phase
  c2v_t [P-1:0] rule_message;
  c2v_t [NEW_RULE_DEPTH:1][P-1:0] rule_d;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      rule_message[lane] = c2v_rule(cnu_mem_state[lane], phase_column);
    end
  end

  always_ff @(posedge clk) begin
    rule_d <= {rule_d[NEW_RULE_DEPTH-1:1], rule_message};
  end

  a_new_rule :
  assert property (@(posedge clk) disable iff (checks_off)
    cnu_vnu_new_valid |-> cnu_vnu_new == rule_d[NEW_RULE_DEPTH]);

  // Pair rule cases seen by the new C2V generator
  pair_cases_t new_cases;

  assign new_cases = pair_cases(cnu_mem_state, phase_column);

  c_pair_different :
  cover property (@(posedge clk) disable iff (checks_off) phase_active && new_cases.different);

  c_pair_two_seconds :
  cover property (@(posedge clk) disable iff (checks_off) phase_active && new_cases.two_seconds);

  c_pair_one_second :
  cover property (@(posedge clk) disable iff (checks_off) phase_active && new_cases.one_second);

  c_pair_no_second :
  cover property (@(posedge clk) disable iff (checks_off) phase_active && new_cases.no_second);

  c_pair_own_min1 :
  cover property (@(posedge clk) disable iff (checks_off) phase_active && new_cases.own_min1);

  // Timing corners
  c_phase_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) acc_finish_s1 && phase_active);

  c_state_after_last_column :
  cover property (@(posedge clk) disable iff (checks_off)
    state_wanted && sched_valid_d[STATE_DELAY+1] && sched_cmd_d[STATE_DELAY+1].last_col);

endmodule
