// Unit testbench of brd_cnu against the check-node function of the C model
module brd_cnu_tb;
  import brd_pkg::*;

  `include "brd_dpi_unit.svh"

  // Bench arithmetic runs in int and longint and reads narrow fields through
  // int arguments, so widened operands and partly used ints are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int ROW_NEW = 0;
  localparam int ROW_OLD = 1;
  localparam int STATE_DELAY = LAT_CMD_TO_RAM + 1;
  localparam int DRAIN_CYCLES = LAT_LAST_TO_NEW + NB_COLS + 8;
  localparam int DEFAULT_RANDOM_GROUPS = 12;
  localparam int R3_MIN1_COLUMN = 5;
  localparam int R3_MIN2_COLUMN = 9;
  localparam int STATE_BUS_W = $bits(row_state_t) * P;
  localparam int JUNK_W = ((STATE_BUS_W + 63) / 64) * 64;

  // Ports
  logic clk;
  logic rst_n;
  logic sched_cmd_valid;
  issue_cmd_t sched_cmd;
  logic mem_cnu_state_valid;
  row_state_t [P-1:0] mem_cnu_state;
  logic cnu_vnu_old_valid;
  c2v_t [P-1:0] cnu_vnu_old;
  logic vnu_cnu_valid;
  issue_cmd_t vnu_cnu_cmd;
  v2c_t [P-1:0] vnu_cnu_list;
  logic cnu_vnu_new_valid;
  issue_cmd_t cnu_vnu_new_ctx;
  c2v_t [P-1:0] cnu_vnu_new;
  logic cnu_mem_state_valid;
  layer_t cnu_mem_state_layer;
  group_t cnu_mem_state_group;
  row_state_t [P-1:0] cnu_mem_state;

  brd_cnu u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_cmd_valid    (sched_cmd_valid),
      .sched_cmd          (sched_cmd),
      .mem_cnu_state_valid(mem_cnu_state_valid),
      .mem_cnu_state      (mem_cnu_state),
      .cnu_vnu_old_valid  (cnu_vnu_old_valid),
      .cnu_vnu_old        (cnu_vnu_old),
      .vnu_cnu_valid      (vnu_cnu_valid),
      .vnu_cnu_cmd        (vnu_cnu_cmd),
      .vnu_cnu_list       (vnu_cnu_list),
      .cnu_vnu_new_valid  (cnu_vnu_new_valid),
      .cnu_vnu_new_ctx    (cnu_vnu_new_ctx),
      .cnu_vnu_new        (cnu_vnu_new),
      .cnu_mem_state_valid(cnu_mem_state_valid),
      .cnu_mem_state_layer(cnu_mem_state_layer),
      .cnu_mem_state_group(cnu_mem_state_group),
      .cnu_mem_state      (cnu_mem_state)
  );

  typedef enum int {
    CASE_RANDOM,
    CASE_TIE,
    CASE_FILL,
    CASE_SATURATED,
    CASE_PAIRS,
    CASE_R3
  } case_t;

  // Cover classes, counted from the model's states
  typedef enum int {
    COVER_PAIR_DIFFERENT,
    COVER_PAIR_TWO_SECONDS,
    COVER_PAIR_ONE_SECOND,
    COVER_PAIR_NO_SECOND,
    COVER_OWN_MIN1,
    COVER_OWN_MIN1_SAME_COLUMN,
    COVER_TIE_MIN1,
    COVER_TIE_MIN2,
    COVER_FILL_MIN1,
    COVER_FILL_MIN2,
    COVER_MESSAGE_SATURATED,
    COVER_SUM_SATURATED,
    COVER_OLD_PATH,
    COVER_FIRST_ITER,
    COVER_BACK_TO_BACK,
    COVER_R3,
    NUM_COVERS
  } cover_t;

  typedef struct {
    case_t kind;
    int    number;
  } group_info_t;

  typedef struct {
    int column;
    int number;
  } where_t;

  typedef struct {
    int                 number;
    layer_t             layer;
    group_t             index;
    longint             first;
    longint             last;
    row_state_t [P-1:0] state;
  } state_expect_t;

  // Model state of one lane
  typedef struct {
    int beta;
    int col_hd[BRD_UNIT_COLS];
    int min1[16];
    int idx1[16];
    int min2[16];
    int idx2[16];
  } model_state_t;

  // Run options and results
  int seed;
  int random_groups;
  string cfg_name;
  int errors;
  int cover_count[NUM_COVERS];
  longint cycle;
  longint watchdog_limit;
  bit checking;
  longint plan_time;
  int group_count;
  group_info_t groups[$];

  // Stimulus and expectations by cycle
  issue_cmd_t cmd_plan[longint];
  row_state_t [P-1:0] state_plan[longint];
  issue_cmd_t list_cmd_plan[longint];
  v2c_t [P-1:0] list_plan[longint];
  c2v_t [P-1:0] old_expect[longint];
  where_t old_where[longint];
  issue_cmd_t new_ctx_expect[longint];
  c2v_t [P-1:0] new_expect[longint];
  int new_number[longint];
  state_expect_t state_queue[$];

  // Lists of the group being planned
  v2c_t [P-1:0] group_lists[NB_COLS];
  logic [63:0] junk_state;

  // The checks read a copy of the reset, so that the reset net itself
  // feeds only the unit's flops.
  logic in_reset;

  assign in_reset = !rst_n;

  // Clock
  initial cycle = 0;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Random numbers
  function automatic int below(input int bound);
    return brd_unit_random(bound);
  endfunction

  function automatic bit chance(input int percent);
    return brd_unit_random(100) < percent;
  endfunction

  // Junk on idle buses comes from a cheap local generator, so it costs no
  // model calls and does not disturb the stimulus sequence.
  function automatic logic [JUNK_W-1:0] junk();
    logic [JUNK_W-1:0] bits;
    for (int chunk = 0; chunk < JUNK_W / 64; chunk++) begin
      junk_state = junk_state ^ (junk_state << 13);
      junk_state = junk_state ^ (junk_state >> 7);
      junk_state = junk_state ^ (junk_state << 17);
      bits[chunk*64+:64] = junk_state;
    end
    return bits;
  endfunction

  function automatic int clamp(input int value, input int limit);
    return value > limit ? limit : value;
  endfunction

  function automatic string case_name(input int number);
    foreach (groups[k]) begin
      if (groups[k].number == number) return groups[k].kind.name();
    end
    return "none";
  endfunction

  // Failure reports
  function automatic void mismatch(input string port, input int number, input int lane,
                                   input int column, input string field, input longint expected,
                                   input longint seen);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display(
          "MISMATCH unit brd_cnu cfg %s seed %0d cycle %0d group %0d case %s lane %0d column %0d %s.%s expected %0d seen %0d",
          cfg_name, seed, cycle, number, case_name(number), lane, column, port, field, expected,
          seen);
    end
  endfunction

  function automatic void protocol_error(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("PROTOCOL unit brd_cnu cfg %s seed %0d cycle %0d: %s", cfg_name, seed, cycle,
               message);
    end
  endfunction

  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (unit brd_cnu cfg %s seed %0d cycle %0d)", reason, cfg_name, seed,
             cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  // Model access
  function automatic model_state_t model_state(input int row);
    model_state_t state;
    brd_unit_row_state(row, state.beta, state.col_hd, state.min1, state.idx1, state.min2,
                       state.idx2);
    return state;
  endfunction

  function automatic row_state_t pack_state(input model_state_t state);
    row_state_t packed_state;
    packed_state.beta = gf_t'(state.beta);
    for (int column = 0; column < NB_COLS; column++) begin
      packed_state.col_hd[column] = gf_t'(state.col_hd[column]);
    end
    for (int e = 1; e <= NUM_DEV; e++) begin
      packed_state.min1[e] = msg_t'(state.min1[e]);
      packed_state.idx1[e] = col_t'(state.idx1[e]);
      packed_state.min2[e] = msg_t'(state.min2[e]);
      packed_state.idx2[e] = col_t'(state.idx2[e]);
    end
    return packed_state;
  endfunction

  function automatic c2v_t model_output(input int row, input int column);
    c2v_t message;
    int hd;
    int value[16];
    brd_unit_row_output(row, column, hd, value);
    message.hd = gf_t'(hd);
    for (int e = 1; e <= NUM_DEV; e++) message.rel[e] = msg_t'(value[e]);
    return message;
  endfunction

  // Adds one list to a model row and counts how it met the running state
  function automatic void model_add(input int row, input int column, input v2c_t list);
    int eta[16];
    int value[16];
    int q[16];
    bit kept[16];
    model_state_t running;
    running = model_state(row);
    for (int e = 0; e < 16; e++) begin
      eta[e] = 0;
      value[e] = 0;
      q[e] = int'(list.fill);
      kept[e] = 1'b0;
    end
    for (int k = 1; k < N_M; k++) begin
      eta[k] = int'(list.entry[k].eta);
      value[k] = int'(list.entry[k].value);
      q[eta[k]] = value[k];
      kept[eta[k]] = 1'b1;
    end
    for (int e = 1; e <= NUM_DEV; e++) begin
      if (q[e] < MSG_MAX && q[e] == running.min1[e]) cover_count[COVER_TIE_MIN1]++;
      if (q[e] < MSG_MAX && q[e] > running.min1[e] && q[e] == running.min2[e]) begin
        cover_count[COVER_TIE_MIN2]++;
      end
      if (!kept[e] && q[e] < running.min1[e]) cover_count[COVER_FILL_MIN1]++;
      if (!kept[e] && q[e] >= running.min1[e] && q[e] < running.min2[e]) begin
        cover_count[COVER_FILL_MIN2]++;
      end
    end
    brd_unit_row_add(row, column, int'(list.hd), eta, value, int'(list.fill));
  endfunction

  // First and second choices of one output column, as the pair rule reads them
  function automatic void count_pairs(input model_state_t state, input int column,
                                      input c2v_t message);
    int first[16];
    int from[16];
    bit second_ok[16];
    bit own[16];
    for (int e = 1; e <= NUM_DEV; e++) begin
      own[e] = state.idx1[e] == column;
      if (!own[e]) begin
        first[e] = state.min1[e];
        from[e] = state.idx1[e];
        second_ok[e] = state.idx2[e] != column;
      end else begin
        first[e] = state.min2[e];
        from[e] = state.idx2[e];
        second_ok[e] = 1'b0;
        if (state.idx2[e] != column) cover_count[COVER_OWN_MIN1]++;
      end
    end
    for (int low = 1; low < NUM_DEV; low++) begin
      for (int high = low + 1; high <= NUM_DEV; high++) begin
        if (first[low] + first[high] > MSG_MAX && first[low] < MSG_MAX && first[high] < MSG_MAX)
        begin
          cover_count[COVER_SUM_SATURATED]++;
        end
        if (from[low] != from[high]) begin
          cover_count[COVER_PAIR_DIFFERENT]++;
        end else begin
          if ((own[low] || own[high]) && (second_ok[low] || second_ok[high])) begin
            cover_count[COVER_OWN_MIN1_SAME_COLUMN]++;
          end
          if (second_ok[low] && second_ok[high]) cover_count[COVER_PAIR_TWO_SECONDS]++;
          else if (second_ok[low] || second_ok[high]) cover_count[COVER_PAIR_ONE_SECOND]++;
          else cover_count[COVER_PAIR_NO_SECOND]++;
        end
      end
    end
    for (int e = 1; e <= NUM_DEV; e++) begin
      if (int'(message.rel[e]) == MSG_MAX) cover_count[COVER_MESSAGE_SATURATED]++;
    end
  endfunction

  // Truncation as the variable node does it: deviations by (value, field
  // element), the first n_m - 1 kept, the rest at the fill
  function automatic v2c_t list_from_q(input int q[16], input int hd, input int offset);
    v2c_t list;
    int   order[NUM_DEV];
    int   swap;
    for (int k = 0; k < NUM_DEV; k++) order[k] = k + 1;
    for (int k = 1; k < NUM_DEV; k++) begin
      for (int m = k; m > 0; m--) begin
        if (q[order[m]] * 16 + (hd ^ order[m]) < q[order[m-1]] * 16 + (hd ^ order[m-1])) begin
          swap = order[m];
          order[m] = order[m-1];
          order[m-1] = swap;
        end
      end
    end
    list.hd = gf_t'(hd);
    list.entry[0] = '0;
    for (int k = 1; k < N_M; k++) begin
      list.entry[k].eta   = gf_t'(order[k-1]);
      list.entry[k].value = msg_t'(q[order[k-1]]);
    end
    list.fill = msg_t'(clamp(q[order[N_M-2]] + offset, MSG_MAX));
    return list;
  endfunction

  // Lists of one group for every lane and column
  task automatic make_lists(input case_t kind);
    int q[16];
    int template_q[16];
    int offset;
    int base;
    int range;
    int low;
    int high;
    int column_a;
    int column_b;
    int column_c;
    int column_d;
    int column_e;
    int column_f;
    int picks[6];
    bit clash;
    int value_a;
    int value_b;
    bit all_max;

    for (int lane = 0; lane < P; lane++) begin
      // Group context of the lane
      for (int e = 0; e < 16; e++) template_q[e] = below(4);
      for (int k = 0; k < 6; k++) begin
        do begin
          picks[k] = below(NB_COLS);
          clash = 1'b0;
          for (int m = 0; m < k; m++) clash |= picks[m] == picks[k];
        end while (clash);
      end
      column_a = picks[0];
      column_b = picks[1];
      column_c = picks[2];
      column_d = picks[3];
      column_e = picks[4];
      column_f = picks[5];
      value_a  = below(MSG_MAX / 2);
      value_b  = value_a + below(MSG_MAX - value_a);

      for (int column = 0; column < NB_COLS; column++) begin
        q[0]   = 0;
        offset = below(4);
        case (kind)
          CASE_TIE: begin
            for (int e = 1; e < 16; e++) begin
              q[e] = chance(70) ? template_q[e] : template_q[e] + below(2);
            end
            offset = below(2);
          end
          CASE_FILL: begin
            base = below(MSG_MAX / 2);
            for (int e = 1; e < 16; e++) q[e] = base + below(3);
            offset = below(2);
          end
          CASE_SATURATED: begin
            all_max = chance(20);
            for (int e = 1; e < 16; e++) begin
              if (all_max) q[e] = MSG_MAX;
              else if (chance(50)) q[e] = MSG_MAX - below(2);
              else q[e] = MSG_MAX / 2 + below(MSG_MAX / 2 + 1);
            end
            offset = below(MSG_MAX + 1);
          end
          CASE_PAIRS: begin
            // Minima of deviations 1 and 2 (pair of 3) and of 4 and 8
            // (pair of 12) placed on chosen columns over a high background
            low  = MSG_MAX / 4;
            high = MSG_MAX - 3;
            for (int e = 1; e < 16; e++) q[e] = high + below(4);
            if (column == column_a) begin
              q[1] = below(low / 2);
              q[2] = below(low / 2);
            end
            if (column == column_b) q[1] = low / 2 + below(low / 2);
            if (column == column_c) q[2] = low / 2 + below(low / 2);
            if (column == column_d) begin
              q[4] = below(low / 2);
              q[8] = low / 2 + below(low / 2);
            end
            if (column == column_e) q[8] = below(low / 2);
            if (column == column_f) q[4] = low / 2 + below(low / 2);
            offset = below(3);
          end
          CASE_R3: begin
            for (int e = 1; e < 16; e++) q[e] = MSG_MAX;
            if (column == R3_MIN1_COLUMN) begin
              q[1] = value_a;
              q[2] = value_a;
            end
            if (column == R3_MIN2_COLUMN) begin
              q[1] = value_b;
              q[2] = value_b;
            end
          end
          default: begin
            range = chance(50) ? MSG_MAX + 1 : 1 + below(MSG_MAX / 2);
            low   = below(MSG_MAX + 2 - range);
            for (int e = 1; e < 16; e++) q[e] = low + below(range);
            offset = chance(70) ? below(4) : below(MSG_MAX + 1);
          end
        endcase
        group_lists[column][lane] = list_from_q(q, below(16), offset);
      end
    end
  endtask

  // Rows of every lane from group_lists: finished states and output columns
  task automatic run_rows(input int row, input case_t kind, output model_state_t states[P],
                          output c2v_t [P-1:0] messages[NB_COLS]);
    c2v_t message;
    for (int lane = 0; lane < P; lane++) begin
      brd_unit_row_clear(row);
      for (int column = 0; column < NB_COLS; column++) begin
        model_add(row, column, group_lists[column][lane]);
      end
      states[lane] = model_state(row);
      for (int column = 0; column < NB_COLS; column++) begin
        message = model_output(row, column);
        messages[column][lane] = message;
        count_pairs(states[lane], column, message);
      end
      if (kind == CASE_R3) check_r3(states[lane], messages, lane);
    end
  endtask

  // Design review R3: column 9 sees neither its own min2 values nor a sum
  // of them, so the pair {1, 2} of deviation 3 is saturated for it
  function automatic void check_r3(input model_state_t state, input c2v_t [P-1:0] messages[NB_COLS],
                                   input int lane);
    int min1;
    int min2;
    min1 = state.min1[1];
    min2 = state.min2[1];
    if (state.idx1[1] != R3_MIN1_COLUMN || state.idx1[2] != R3_MIN1_COLUMN ||
        state.idx2[1] != R3_MIN2_COLUMN || state.idx2[2] != R3_MIN2_COLUMN) begin
      test_fail("R3 row was not built as intended");
    end
    if (int'(messages[R3_MIN2_COLUMN][lane].rel[3]) != MSG_MAX ||
        int'(messages[0][lane].rel[3]) != clamp(
            min1 + min2, MSG_MAX
        )) begin
      test_fail($sformatf("model breaks the R3 rule in lane %0d", lane));
    end
    cover_count[COVER_R3]++;
  endfunction

  // One group: commands with gaps, the old row state, lists and expectations
  task automatic plan_group(input case_t kind, input bit first_iter);
    longint times[NB_COLS];
    issue_cmd_t commands[NB_COLS];
    model_state_t states[P];
    c2v_t [P-1:0] messages[NB_COLS];
    row_state_t [P-1:0] packed_states;
    state_expect_t expected_state;
    int gap_pct;
    int number;
    layer_t layer;
    group_t index;
    seq_t seq;
    buf_t buffer;

    number = group_count;
    group_count++;
    groups.push_back('{kind: kind, number: number});
    layer  = layer_t'(below(NB_ROWS));
    index  = group_t'(below(GROUPS));
    seq    = seq_t'(number);
    buffer = buf_t'(below(NUM_CH_BUF));

    // Issue times, sometimes back to back with the previous group
    gap_pct = below(3) * 20;
    times[0] = plan_time + (chance(50) ? 0 : chance(80) ? 1 + below(3) : below(64));
    if (times[0] == plan_time && number > 0) cover_count[COVER_BACK_TO_BACK]++;
    for (int column = 1; column < NB_COLS; column++) begin
      times[column] = times[column-1] + 1 + (chance(gap_pct) ? 1 + below(3) : 0);
    end
    plan_time = times[NB_COLS-1] + 1;

    for (int column = 0; column < NB_COLS; column++) begin
      commands[column].layer       = layer;
      commands[column].group       = index;
      commands[column].column      = col_t'(column);
      commands[column].seq         = seq;
      commands[column].buffer      = buffer;
      commands[column].ext_bank    = ext_bank_t'(number % NUM_EXT_BANKS);
      commands[column].first_iter  = first_iter;
      commands[column].channel_src = first_iter && layer == '0;
      commands[column].first_col   = column == 0;
      commands[column].last_col    = column == NB_COLS - 1;
      cmd_plan[times[column]]      = commands[column];
    end

    // Old C2V from a row state of the same kind, or zero
    if (first_iter) begin
      cover_count[COVER_FIRST_ITER]++;
      for (int column = 0; column < NB_COLS; column++) begin
        old_expect[times[column]+LAT_ISSUE_DATA] = '0;
        old_where[times[column]+LAT_ISSUE_DATA]  = '{column: column, number: number};
      end
    end else begin
      cover_count[COVER_OLD_PATH]++;
      make_lists(kind);
      run_rows(ROW_OLD, kind, states, messages);
      for (int lane = 0; lane < P; lane++) packed_states[lane] = pack_state(states[lane]);
      state_plan[times[0]+STATE_DELAY] = packed_states;
      for (int column = 0; column < NB_COLS; column++) begin
        old_expect[times[column]+LAT_ISSUE_DATA] = messages[column];
        old_where[times[column]+LAT_ISSUE_DATA]  = '{column: column, number: number};
      end
    end

    // Lists of this group, the new C2V and the finished state
    make_lists(kind);
    run_rows(ROW_NEW, kind, states, messages);
    for (int column = 0; column < NB_COLS; column++) begin
      list_plan[times[column]+LAT_V2C] = group_lists[column];
      list_cmd_plan[times[column]+LAT_V2C] = commands[column];
      new_expect[times[NB_COLS-1]+LAT_LAST_TO_NEW+column] = messages[column];
      new_ctx_expect[times[NB_COLS-1]+LAT_LAST_TO_NEW+column] = commands[column];
      new_number[times[NB_COLS-1]+LAT_LAST_TO_NEW+column] = number;
    end
    for (int lane = 0; lane < P; lane++) packed_states[lane] = pack_state(states[lane]);
    expected_state.number = number;
    expected_state.layer  = layer;
    expected_state.index  = index;
    expected_state.first  = times[NB_COLS-1] + LAT_V2C + 1;
    expected_state.last   = times[NB_COLS-1] + LAT_LAST_TO_NEW + NB_COLS - 1;
    expected_state.state  = packed_states;
    state_queue.push_back(expected_state);
    watchdog_limit = plan_time + 4 * DRAIN_CYCLES;
  endtask

  // Comparisons
  function automatic void compare_c2v(input string port, input int number, input int column,
                                      input c2v_t [P-1:0] expected, input c2v_t [P-1:0] seen);
    for (int lane = 0; lane < P; lane++) begin
      if ($isunknown(seen[lane])) begin
        mismatch(port, number, lane, column, "known", 1, 0);
      end else begin
        if (seen[lane].hd != expected[lane].hd) begin
          mismatch(port, number, lane, column, "hd", expected[lane].hd, seen[lane].hd);
        end
        for (int e = 1; e <= NUM_DEV; e++) begin
          if (seen[lane].rel[e] != expected[lane].rel[e]) begin
            mismatch(port, number, lane, column, $sformatf("rel[%0d]", e), expected[lane].rel[e],
                     seen[lane].rel[e]);
          end
        end
      end
    end
  endfunction

  function automatic void compare_state(input state_expect_t expected);
    string port;
    port = "cnu_mem_state";
    if (cnu_mem_state_layer !== expected.layer) begin
      mismatch(port, expected.number, -1, -1, "layer", expected.layer, cnu_mem_state_layer);
    end
    if (cnu_mem_state_group !== expected.index) begin
      mismatch(port, expected.number, -1, -1, "group", expected.index, cnu_mem_state_group);
    end
    for (int lane = 0; lane < P; lane++) begin
      if ($isunknown(cnu_mem_state[lane])) begin
        mismatch(port, expected.number, lane, -1, "known", 1, 0);
        continue;
      end
      if (cnu_mem_state[lane].beta != expected.state[lane].beta) begin
        mismatch(port, expected.number, lane, -1, "beta", expected.state[lane].beta,
                 cnu_mem_state[lane].beta);
      end
      for (int column = 0; column < NB_COLS; column++) begin
        if (cnu_mem_state[lane].col_hd[column] != expected.state[lane].col_hd[column]) begin
          mismatch(port, expected.number, lane, column, "col_hd",
                   expected.state[lane].col_hd[column], cnu_mem_state[lane].col_hd[column]);
        end
      end
      for (int e = 1; e <= NUM_DEV; e++) begin
        if (cnu_mem_state[lane].min1[e] != expected.state[lane].min1[e]) begin
          mismatch(port, expected.number, lane, -1, $sformatf("min1[%0d]", e),
                   expected.state[lane].min1[e], cnu_mem_state[lane].min1[e]);
        end
        if (cnu_mem_state[lane].idx1[e] != expected.state[lane].idx1[e]) begin
          mismatch(port, expected.number, lane, -1, $sformatf("idx1[%0d]", e),
                   expected.state[lane].idx1[e], cnu_mem_state[lane].idx1[e]);
        end
        if (cnu_mem_state[lane].min2[e] != expected.state[lane].min2[e]) begin
          mismatch(port, expected.number, lane, -1, $sformatf("min2[%0d]", e),
                   expected.state[lane].min2[e], cnu_mem_state[lane].min2[e]);
        end
        if (cnu_mem_state[lane].idx2[e] != expected.state[lane].idx2[e]) begin
          mismatch(port, expected.number, lane, -1, $sformatf("idx2[%0d]", e),
                   expected.state[lane].idx2[e], cnu_mem_state[lane].idx2[e]);
        end
      end
    end
  endfunction

  function automatic void compare_ctx(input int number, input issue_cmd_t expected,
                                      input issue_cmd_t seen);
    if (seen !== expected) begin
      mismatch("cnu_vnu_new_ctx", number, -1, int'(expected.column), "ctx", longint'(expected),
               longint'(seen));
    end
  endfunction

  // Outputs seen during one cycle
  function automatic void check_outputs(input longint now);
    if (in_reset) begin
      if (cnu_vnu_old_valid !== 1'b0 || cnu_vnu_new_valid !== 1'b0 ||
          cnu_mem_state_valid !== 1'b0) begin
        protocol_error("output valid not low in reset");
      end
      return;
    end
    if (!checking) return;

    // Old C2V
    if (old_expect.exists(now)) begin
      if (cnu_vnu_old_valid !== 1'b1) begin
        mismatch("cnu_vnu_old", old_where[now].number, -1, old_where[now].column, "valid", 1,
                 cnu_vnu_old_valid);
      end else begin
        compare_c2v("cnu_vnu_old", old_where[now].number, old_where[now].column, old_expect[now],
                    cnu_vnu_old);
      end
      old_expect.delete(now);
      old_where.delete(now);
    end else if (cnu_vnu_old_valid !== 1'b0) begin
      protocol_error($sformatf("cnu_vnu_old_valid is %b with no command", cnu_vnu_old_valid));
    end

    // New C2V
    if (new_expect.exists(now)) begin
      if (cnu_vnu_new_valid !== 1'b1) begin
        mismatch("cnu_vnu_new", new_number[now], -1, int'(new_ctx_expect[now].column), "valid", 1,
                 cnu_vnu_new_valid);
      end else begin
        compare_ctx(new_number[now], new_ctx_expect[now], cnu_vnu_new_ctx);
        compare_c2v("cnu_vnu_new", new_number[now], int'(new_ctx_expect[now].column),
                    new_expect[now], cnu_vnu_new);
      end
      new_expect.delete(now);
      new_ctx_expect.delete(now);
      new_number.delete(now);
    end else if (cnu_vnu_new_valid !== 1'b0) begin
      protocol_error($sformatf("cnu_vnu_new_valid is %b outside an output phase", cnu_vnu_new_valid
                     ));
    end

    // Finished row state, once a group, in group order
    if (cnu_mem_state_valid === 1'b1) begin
      if (state_queue.size() == 0) begin
        protocol_error("row state written with no group finished");
      end else begin
        if (now < state_queue[0].first) begin
          protocol_error(
              $sformatf("row state of group %0d written before its last list", state_queue[0].number
              ));
        end
        compare_state(state_queue[0]);
        void'(state_queue.pop_front());
      end
    end else if (cnu_mem_state_valid !== 1'b0) begin
      protocol_error("cnu_mem_state_valid unknown");
    end
    if (state_queue.size() != 0 && now > state_queue[0].last) begin
      protocol_error(
          $sformatf(
          "row state of group %0d not written by the end of its output phase", state_queue[0].number
          ));
      void'(state_queue.pop_front());
    end
  endfunction

  // Inputs for one cycle, junk on every idle bus
  task automatic drive_inputs(input longint now);
    logic [JUNK_W-1:0] bits;
    sched_cmd_valid <= cmd_plan.exists(now);
    bits = junk();
    sched_cmd <= cmd_plan.exists(now) ? cmd_plan[now] : bits[$bits(issue_cmd_t)-1:0];
    cmd_plan.delete(now);

    mem_cnu_state_valid <= state_plan.exists(now);
    bits = junk();
    mem_cnu_state <= state_plan.exists(now) ? state_plan[now] : bits[STATE_BUS_W-1:0];
    state_plan.delete(now);

    vnu_cnu_valid <= list_plan.exists(now);
    bits = junk();
    vnu_cnu_cmd <= list_cmd_plan.exists(now) ? list_cmd_plan[now] : bits[$bits(issue_cmd_t)-1:0];
    bits = junk();
    vnu_cnu_list <= list_plan.exists(now) ? list_plan[now] : bits[$bits(vnu_cnu_list)-1:0];
    list_plan.delete(now);
    list_cmd_plan.delete(now);
  endtask

  always @(posedge clk) begin
    check_outputs(cycle);
    drive_inputs(cycle + 1);
    if (cycle + 1 > watchdog_limit) test_fail("watchdog");
    cycle <= cycle + 1;
  end

  function automatic bit plans_empty();
    return cmd_plan.size() == 0 && state_plan.size() == 0 && list_plan.size() == 0 &&
        old_expect.size() == 0 && new_expect.size() == 0 && state_queue.size() == 0;
  endfunction

  function automatic void clear_plans();
    cmd_plan.delete();
    state_plan.delete();
    list_cmd_plan.delete();
    list_plan.delete();
    old_expect.delete();
    old_where.delete();
    new_ctx_expect.delete();
    new_expect.delete();
    new_number.delete();
    state_queue.delete();
  endfunction

  task automatic run_plans();
    while (!plans_empty()) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // A build for another configuration must not pass by accident
  function automatic void check_size(input string name, input int built);
    int asked;
    if ($value$plusargs({name, "=%d"}, asked) && asked != built) begin
      test_fail($sformatf("built with %s %0d, run asked for %0d", name, built, asked));
    end
  endfunction

  case_t schedule[$];

  initial begin
    case_t kind;
    int pick;
    cover_t cover_class;

    checking = 1'b0;
    errors = 0;
    group_count = 0;
    watchdog_limit = 100_000;
    junk_state = 64'h9E37_79B9_7F4A_7C15;
    foreach (cover_count[k]) cover_count[k] = 0;
    rst_n = 1'b1;
    sched_cmd_valid = 1'b0;
    sched_cmd = '0;
    mem_cnu_state_valid = 1'b0;
    mem_cnu_state = '0;
    vnu_cnu_valid = 1'b0;
    vnu_cnu_cmd = '0;
    vnu_cnu_list = '0;

    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("GROUPS=%d", random_groups)) random_groups = DEFAULT_RANDOM_GROUPS;
    cfg_name = $sformatf("Z%0d_P%0d_NM%0d_WM%0d", Z, P, N_M, W_M);
    $display("unit brd_cnu cfg %s seed %0d NB_COLS %0d", cfg_name, seed, NB_COLS);
    check_size("Z", Z);
    check_size("P", P);
    check_size("N_M", N_M);
    check_size("W_M", W_M);
    if (NB_COLS <= R3_MIN2_COLUMN || NB_COLS < 6 || NB_COLS > BRD_UNIT_COLS) begin
      test_fail("NB_COLS out of the range this bench handles");
    end
    if (brd_unit_init(N_M, W_M) != 0) test_fail("model refused the configuration");
    brd_unit_seed(seed);

    // Directed cases on both old-C2V paths, then random groups, shuffled
    schedule = '{
        CASE_R3,
        CASE_PAIRS,
        CASE_PAIRS,
        CASE_TIE,
        CASE_TIE,
        CASE_FILL,
        CASE_FILL,
        CASE_SATURATED,
        CASE_SATURATED
    };
    for (int k = 0; k < random_groups; k++) schedule.push_back(CASE_RANDOM);
    for (int k = schedule.size() - 1; k > 0; k--) begin
      pick = below(k + 1);
      kind = schedule[k];
      schedule[k] = schedule[pick];
      schedule[pick] = kind;
    end

    // Reset, asserted at time 1 so that a falling edge reaches every flop
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    checking  = 1'b1;
    plan_time = cycle + 1;

    foreach (schedule[k]) begin
      plan_group(schedule[k], schedule[k] != CASE_R3 && chance(30));
    end
    // Every case again from the first iteration, so the zero old C2V meets it
    plan_group(CASE_R3, 1'b1);
    plan_group(CASE_PAIRS, 1'b1);
    run_plans();

    // Reset in the middle of a group, then a group from the first cycle out of reset
    plan_time = cycle + 2;
    plan_group(CASE_RANDOM, 1'b0);
    pick = below(NB_COLS + LAT_LAST_TO_NEW);
    repeat (pick + 3) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    clear_plans();
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    plan_time = cycle + 1;
    plan_group(CASE_RANDOM, 1'b0);
    run_plans();

    // Cover classes
    for (int k = 0; k < NUM_COVERS; k++) begin
      cover_class = cover_t'(k);
      $display("cover %s %0d", cover_class.name(), cover_count[k]);
      if (cover_count[k] == 0) begin
        errors++;
        $display("COVER unit brd_cnu cfg %s seed %0d: class %s never seen", cfg_name, seed,
                 cover_class.name());
      end
    end
    if (errors != 0) test_fail($sformatf("%0d errors", errors));
    $display("unit brd_cnu cfg %s seed %0d: %0d groups, %0d cycles", cfg_name, seed, group_count,
             cycle);
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endmodule
