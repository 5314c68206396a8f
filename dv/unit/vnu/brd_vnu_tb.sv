// Unit testbench of brd_vnu against the extrinsic, truncation and APP update of the C model
module brd_vnu_tb;
  import brd_pkg::*;
  import brd_code_pkg::*;

  `include "brd_dpi_unit.svh"

  // Bench arithmetic runs in int and longint and reads narrow fields through
  // int arguments, so widened operands and partly used ints are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int ITERATIONS = 2;
  localparam int DEFAULT_ATTEMPTS = 6;
  localparam int DRAIN_CYCLES = LAT_LAST_TO_RETIRE + NB_COLS + 8;
  localparam int APP_BUS_W = $bits(app_word_t) * P;
  localparam int C2V_BUS_W = $bits(c2v_t) * P;
  localparam int JUNK_W = ((APP_BUS_W + 63) / 64) * 64;

  // Ports
  logic clk;
  logic rst_n;
  logic term_vnu_start;
  msg_t term_vnu_offset;
  logic mem_vnu_valid;
  issue_cmd_t mem_vnu_cmd;
  app_word_t [P-1:0] mem_vnu_app;
  gf_t [P-1:0] mem_vnu_ch_hd;
  logic cnu_vnu_old_valid;
  c2v_t [P-1:0] cnu_vnu_old;
  logic vnu_cnu_valid;
  issue_cmd_t vnu_cnu_cmd;
  v2c_t [P-1:0] vnu_cnu_list;
  logic cnu_vnu_new_valid;
  issue_cmd_t cnu_vnu_new_ctx;
  c2v_t [P-1:0] cnu_vnu_new;
  logic vnu_mem_valid;
  issue_cmd_t vnu_mem_ctx;
  app_word_t [P-1:0] vnu_mem_app;
  logic vnu_hd_valid;
  issue_cmd_t vnu_hd_ctx;
  gf_t [P-1:0] vnu_hd_old;
  gf_t [P-1:0] vnu_hd_new;

  brd_vnu u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .term_vnu_start   (term_vnu_start),
      .term_vnu_offset  (term_vnu_offset),
      .mem_vnu_valid    (mem_vnu_valid),
      .mem_vnu_cmd      (mem_vnu_cmd),
      .mem_vnu_app      (mem_vnu_app),
      .mem_vnu_ch_hd    (mem_vnu_ch_hd),
      .cnu_vnu_old_valid(cnu_vnu_old_valid),
      .cnu_vnu_old      (cnu_vnu_old),
      .vnu_cnu_valid    (vnu_cnu_valid),
      .vnu_cnu_cmd      (vnu_cnu_cmd),
      .vnu_cnu_list     (vnu_cnu_list),
      .cnu_vnu_new_valid(cnu_vnu_new_valid),
      .cnu_vnu_new_ctx  (cnu_vnu_new_ctx),
      .cnu_vnu_new      (cnu_vnu_new),
      .vnu_mem_valid    (vnu_mem_valid),
      .vnu_mem_ctx      (vnu_mem_ctx),
      .vnu_mem_app      (vnu_mem_app),
      .vnu_hd_valid     (vnu_hd_valid),
      .vnu_hd_ctx       (vnu_hd_ctx),
      .vnu_hd_old       (vnu_hd_old),
      .vnu_hd_new       (vnu_hd_new)
  );

  typedef enum int {
    CASE_RANDOM,
    CASE_HD_TIE,
    CASE_MIN_TIE,
    CASE_BOUNDARY,
    CASE_SATURATED
  } case_t;

  localparam int NUM_CASES = 5;

  // Cover classes, counted from the stimulus and the model's results
  typedef enum int {
    COVER_HD_OLD_TIE,
    COVER_HD_NEW_TIE,
    COVER_MIN_TIE,
    COVER_LIST_ZERO,
    COVER_BOUNDARY_TIE,
    COVER_BOUNDARY_FIELD_ORDER,
    COVER_T_SATURATED,
    COVER_V_SATURATED,
    COVER_FILL_SATURATED,
    COVER_APP_SATURATED,
    COVER_CHANNEL,
    COVER_CHANNEL_HD_DIFFERS,
    COVER_FIRST_ITER,
    COVER_LATER_ITER,
    COVER_OFFSET_ZERO,
    COVER_OFFSET_MAX,
    NUM_COVERS
  } cover_t;

  typedef struct {
    int number;
    int column;
  } where_t;

  typedef struct {
    int value[16];
    int hd;
  } message_t;

  // Run options and results
  int seed;
  int attempts;
  string cfg_name;
  int errors;
  int cover_count[NUM_COVERS];
  longint cycle;
  longint watchdog_limit;
  bit checking;
  longint plan_time;
  longint drain_time;
  longint bank_free[NUM_EXT_BANKS];
  int group_count;
  case_t group_kind[$];
  int gf_product[16][16];
  logic [63:0] junk_state;

  // Stimulus and expectations by cycle
  msg_t start_plan[longint];
  issue_cmd_t mem_cmd_plan[longint];
  app_word_t [P-1:0] mem_app_plan[longint];
  gf_t [P-1:0] mem_hd_plan[longint];
  c2v_t [P-1:0] old_plan[longint];
  issue_cmd_t new_ctx_plan[longint];
  c2v_t [P-1:0] new_plan[longint];
  issue_cmd_t list_cmd_expect[longint];
  v2c_t [P-1:0] list_expect[longint];
  where_t list_where[longint];
  issue_cmd_t retire_ctx_expect[longint];
  app_word_t [P-1:0] app_expect[longint];
  gf_t [P-1:0] hd_old_expect[longint];
  gf_t [P-1:0] hd_new_expect[longint];
  where_t retire_where[longint];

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

  // Failure reports
  function automatic void mismatch(input string port, input where_t where, input int lane,
                                   input string field, input longint expected, input longint seen);
    string kind;
    errors++;
    kind = where.number < group_kind.size() ? group_kind[where.number].name() : "none";
    if (errors <= REPORT_LIMIT) begin
      $display(
          "MISMATCH unit brd_vnu cfg %s seed %0d cycle %0d group %0d case %s lane %0d column %0d %s.%s expected %0d seen %0d",
          cfg_name, seed, cycle, where.number, kind, lane, where.column, port, field, expected,
          seen);
    end
  endfunction

  function automatic void protocol_error(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("PROTOCOL unit brd_vnu cfg %s seed %0d cycle %0d: %s", cfg_name, seed, cycle,
               message);
    end
  endfunction

  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (unit brd_vnu cfg %s seed %0d cycle %0d)", reason, cfg_name, seed,
             cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  // Field helpers
  function automatic int lowest_zero(input int word[16]);
    for (int x = 0; x < 16; x++) begin
      if (word[x] == 0) return x;
    end
    return 15;
  endfunction

  function automatic int zeros(input int word[16]);
    int count;
    count = 0;
    for (int x = 0; x < 16; x++) count += word[x] == 0 ? 1 : 0;
    return count;
  endfunction

  // C2V value seen by variable-domain element x of an edge with coefficient h
  function automatic int c2v_var(input message_t message, input int h, input int x);
    int y;
    y = gf_product[h][x] ^ message.hd;
    return y == 0 ? 0 : message.value[y];
  endfunction

  function automatic message_t zero_message();
    message_t message;
    message.hd = 0;
    for (int e = 0; e < 16; e++) message.value[e] = 0;
    return message;
  endfunction

  function automatic message_t random_message(input int low, input int range);
    message_t message;
    message.hd = below(16);
    message.value[0] = 0;
    for (int e = 1; e < 16; e++) message.value[e] = clamp(low + below(range), MSG_MAX);
    return message;
  endfunction

  function automatic c2v_t pack_message(input message_t message);
    c2v_t packed_message;
    packed_message.hd = gf_t'(message.hd);
    for (int e = 1; e <= NUM_DEV; e++) packed_message.rel[e] = msg_t'(message.value[e]);
    return packed_message;
  endfunction

  // APP word normalized to a zero minimum, so it looks like a stored word
  function automatic void normalize(inout int word[16]);
    int minimum;
    minimum = word[0];
    for (int x = 1; x < 16; x++) minimum = word[x] < minimum ? word[x] : minimum;
    for (int x = 0; x < 16; x++) word[x] = clamp(word[x] - minimum, APP_MAX);
  endfunction

  // Check-domain message with a tie across the truncation boundary, laid
  // into an APP word so that T comes out as exactly that message
  function automatic void boundary_word(input int h, input message_t old, output int word[16]);
    int sorted[NUM_DEV];
    int deviation[NUM_DEV];
    int swap;
    int pick;
    int zv;
    int delta[16];
    int value;

    // Ascending deltas, equal at the last kept place (n_m - 2) and the first
    // dropped one, sometimes with a third equal delta on either side
    value = 1 + below(3);
    for (int k = 0; k < NUM_DEV; k++) begin
      sorted[k] = clamp(value, MSG_MAX);
      value += below(3);
    end
    sorted[N_M-1] = sorted[N_M-2];
    if (chance(30) && N_M < NUM_DEV) sorted[N_M] = sorted[N_M-2];
    else if (chance(30)) sorted[N_M-3] = sorted[N_M-2];
    for (int k = 1; k < NUM_DEV; k++) begin
      if (sorted[k] < sorted[k-1]) sorted[k] = sorted[k-1];
    end

    // Deltas on random deviations, the hard decision often with its top bit
    // set, so that field order and deviation order disagree
    for (int k = 0; k < NUM_DEV; k++) deviation[k] = k + 1;
    for (int k = NUM_DEV - 1; k > 0; k--) begin
      pick = below(k + 1);
      swap = deviation[k];
      deviation[k] = deviation[pick];
      deviation[pick] = swap;
    end
    zv = chance(70) ? 8 + below(8) : below(16);
    delta[0] = 0;
    for (int k = 0; k < NUM_DEV; k++) delta[deviation[k]] = sorted[k];

    // A(x) = V(h x) + Cvar(x), normalized, gives T(x) = V(h x)
    for (int x = 0; x < 16; x++) begin
      word[x] = delta[gf_product[h][x]^zv] + c2v_var(old, h, x);
    end
    normalize(word);
  endfunction

  // APP word of one edge by case
  function automatic void app_word(input case_t kind, input int h, input message_t old,
                                   output int word[16]);
    int range;
    int zero_at;
    case (kind)
      CASE_HD_TIE: begin
        for (int x = 0; x < 16; x++) word[x] = chance(40) ? 0 : below(APP_MAX + 1);
        normalize(word);
      end
      CASE_MIN_TIE: begin
        for (int x = 0; x < 16; x++) word[x] = below(4);
        normalize(word);
      end
      CASE_BOUNDARY: boundary_word(h, old, word);
      CASE_SATURATED: begin
        zero_at = below(16);
        for (int x = 0; x < 16; x++) word[x] = x == zero_at ? 0 : APP_MAX - below(3);
      end
      default: begin
        range = chance(50) ? APP_MAX + 1 : 1 + below(MSG_MAX);
        for (int x = 0; x < 16; x++) word[x] = below(range);
        normalize(word);
      end
    endcase
  endfunction

  // Channel symbol of one edge by case, as an APP word A(x) = R(x ^ z)
  function automatic void channel_word(input case_t kind, input int h, output int word[16],
                                       output int z);
    int rel[16];
    rel[0] = 0;
    z = below(16);
    case (kind)
      CASE_HD_TIE: begin
        if (chance(20)) z = 0;
        for (int e = 1; e < 16; e++) rel[e] = (z == 0 || chance(50)) ? 0 : below(MSG_MAX + 1);
      end
      CASE_MIN_TIE: begin
        for (int e = 1; e < 16; e++) rel[e] = below(3);
      end
      CASE_BOUNDARY: begin
        boundary_word(h, zero_message(), word);
        z = lowest_zero(word);
        for (int e = 1; e < 16; e++) rel[e] = clamp(word[z^e], MSG_MAX);
      end
      CASE_SATURATED: begin
        for (int e = 1; e < 16; e++) rel[e] = MSG_MAX;
      end
      default: begin
        for (int e = 1; e < 16; e++) rel[e] = chance(10) ? 0 : below(MSG_MAX + 1);
      end
    endcase
    for (int x = 0; x < 16; x++) word[x] = rel[x^z];
  endfunction

  function automatic message_t old_message(input case_t kind);
    case (kind)
      CASE_HD_TIE: return chance(50) ? zero_message() : random_message(0, 2);
      CASE_MIN_TIE: return random_message(0, 3);
      CASE_SATURATED: return random_message(MSG_MAX - 3, 4);
      default: return random_message(0, chance(50) ? MSG_MAX + 1 : 4);
    endcase
  endfunction

  function automatic message_t new_message(input case_t kind);
    case (kind)
      CASE_HD_TIE: return chance(50) ? zero_message() : random_message(0, 2);
      CASE_MIN_TIE: return random_message(0, 3);
      CASE_SATURATED: return random_message(MSG_MAX - 3, 4);
      default: return random_message(0, chance(50) ? MSG_MAX + 1 : 8);
    endcase
  endfunction

  // Cover classes of one edge, and the tie rule of design review R6 on
  // the model's own list
  function automatic void count_edge(input int app[16], input bit channel, input int z,
                                     input message_t old, input message_t fresh, input int h,
                                     input int offset, input int t[16], input int v2c_hd,
                                     input int eta[16], input int value[16], input int app_new[16]);
    int difference[16];
    int sum[16];
    int minimum;
    int check[16];
    bit kept[16];
    int last_eta;
    int last_value;

    if (channel) begin
      cover_count[COVER_CHANNEL]++;
      if (lowest_zero(app) != z) cover_count[COVER_CHANNEL_HD_DIFFERS]++;
    end else if (zeros(app) > 1) begin
      cover_count[COVER_HD_OLD_TIE]++;
    end
    if (zeros(app_new) > 1) cover_count[COVER_HD_NEW_TIE]++;
    if (zeros(t) > 1) cover_count[COVER_MIN_TIE]++;
    if (offset == 0) cover_count[COVER_OFFSET_ZERO]++;
    if (offset == MSG_MAX) cover_count[COVER_OFFSET_MAX]++;

    // Values before saturation
    for (int x = 0; x < 16; x++) difference[x] = app[x] - c2v_var(old, h, x);
    minimum = difference[0];
    for (int x = 1; x < 16; x++) minimum = difference[x] < minimum ? difference[x] : minimum;
    for (int x = 0; x < 16; x++) begin
      if (difference[x] - minimum > APP_MAX) cover_count[COVER_T_SATURATED]++;
      if (t[x] > MSG_MAX) cover_count[COVER_V_SATURATED]++;
      sum[x] = t[x] + c2v_var(fresh, h, x);
    end
    minimum = sum[0];
    for (int x = 1; x < 16; x++) minimum = sum[x] < minimum ? sum[x] : minimum;
    for (int x = 0; x < 16; x++) begin
      if (sum[x] - minimum > APP_MAX) cover_count[COVER_APP_SATURATED]++;
    end

    // Check-domain deltas against the list
    for (int x = 0; x < 16; x++) check[gf_product[h][x]] = clamp(t[x], MSG_MAX);
    for (int e = 0; e < 16; e++) kept[e] = 1'b0;
    for (int k = 1; k < N_M; k++) begin
      kept[eta[k]] = 1'b1;
      if (value[k] == 0) cover_count[COVER_LIST_ZERO]++;
    end
    last_eta   = eta[N_M-1];
    last_value = value[N_M-1];
    if (last_value + offset > MSG_MAX) cover_count[COVER_FILL_SATURATED]++;
    for (int e = 1; e < 16; e++) begin
      if (!kept[e] && check[v2c_hd^e] == last_value) begin
        cover_count[COVER_BOUNDARY_TIE]++;
        if (e < last_eta) cover_count[COVER_BOUNDARY_FIELD_ORDER]++;
        if ((v2c_hd ^ e) < (v2c_hd ^ last_eta)) begin
          test_fail($sformatf(
                    "model dropped the lower field element %0d at the boundary", v2c_hd ^ e));
        end
      end
    end
  endfunction

  // One group of an attempt: commands, APP words, C2V and expectations
  task automatic plan_group(input case_t kind, input layer_t layer, input group_t index,
                            input seq_t seq, input bit first_iter, input int offset);
    longint times[NB_COLS];
    issue_cmd_t commands[NB_COLS];
    int bank;
    int gap_pct;
    int number;
    int h;
    int app[16];
    int z;
    int t[16];
    int v2c_hd;
    int eta[16];
    int value[16];
    int fill;
    int app_new[16];
    message_t old;
    message_t fresh;
    bit channel;
    app_word_t [P-1:0] app_bus;
    gf_t [P-1:0] hd_bus;
    c2v_t [P-1:0] old_bus;
    c2v_t [P-1:0] new_bus;
    v2c_t [P-1:0] list_bus;
    app_word_t [P-1:0] app_new_bus;
    gf_t [P-1:0] hd_old_bus;
    gf_t [P-1:0] hd_new_bus;
    longint last;

    number = group_count;
    group_count++;
    group_kind.push_back(kind);
    channel = first_iter && layer == '0;
    if (first_iter) cover_count[COVER_FIRST_ITER]++;
    else cover_count[COVER_LATER_ITER]++;

    // Issue times, the extrinsic bank held until its last group is read back
    bank = number % NUM_EXT_BANKS;
    gap_pct = below(3) * 20;
    times[0] = plan_time + (chance(50) ? 0 : chance(80) ? 1 + below(3) : below(64));
    if (times[0] < bank_free[bank]) times[0] = bank_free[bank];
    for (int column = 1; column < NB_COLS; column++) begin
      times[column] = times[column-1] + 1 + (chance(gap_pct) ? 1 + below(3) : 0);
    end
    last = times[NB_COLS-1];
    plan_time = last + 1;
    bank_free[bank] = last + EXT_BANK_HOLD;

    for (int column = 0; column < NB_COLS; column++) begin
      commands[column].layer       = layer;
      commands[column].group       = index;
      commands[column].column      = col_t'(column);
      commands[column].seq         = seq;
      commands[column].buffer      = buf_t'(number % NUM_CH_BUF);
      commands[column].ext_bank    = ext_bank_t'(bank);
      commands[column].first_iter  = first_iter;
      commands[column].channel_src = channel;
      commands[column].first_col   = column == 0;
      commands[column].last_col    = column == NB_COLS - 1;

      for (int lane = 0; lane < P; lane++) begin
        h = brd_unit_edge_coef(CODE_EXP_A[layer][column], CODE_EXP_B[layer][column],
                               P * int'(index) + lane);
        old = first_iter ? zero_message() : old_message(kind);
        if (channel) begin
          channel_word(kind, h, app, z);
        end else begin
          app_word(kind, h, old, app);
          z = below(16);
        end
        fresh = new_message(kind);
        brd_unit_vnu_issue(app, old.hd, old.value, h, offset, t, v2c_hd, eta, value, fill);
        brd_unit_vnu_retire(t, fresh.hd, fresh.value, h, app_new);
        count_edge(app, channel, z, old, fresh, h, offset, t, v2c_hd, eta, value, app_new);

        for (int x = 0; x < 16; x++) begin
          app_bus[lane][x] = app_t'(app[x]);
          app_new_bus[lane][x] = app_t'(app_new[x]);
        end
        hd_bus[lane] = gf_t'(z);
        old_bus[lane] = pack_message(old);
        new_bus[lane] = pack_message(fresh);
        list_bus[lane].hd = gf_t'(v2c_hd);
        for (int k = 0; k < N_M; k++) begin
          list_bus[lane].entry[k].eta   = gf_t'(eta[k]);
          list_bus[lane].entry[k].value = msg_t'(value[k]);
        end
        list_bus[lane].fill = msg_t'(fill);
        hd_old_bus[lane] = gf_t'(channel ? z : lowest_zero(app));
        hd_new_bus[lane] = gf_t'(brd_unit_hd(app_new));
      end

      mem_cmd_plan[times[column]+LAT_ISSUE_DATA] = commands[column];
      mem_app_plan[times[column]+LAT_ISSUE_DATA] = app_bus;
      mem_hd_plan[times[column]+LAT_ISSUE_DATA] = hd_bus;
      old_plan[times[column]+LAT_ISSUE_DATA] = old_bus;
      list_cmd_expect[times[column]+LAT_V2C] = commands[column];
      list_expect[times[column]+LAT_V2C] = list_bus;
      list_where[times[column]+LAT_V2C] = '{number: number, column: column};
      new_ctx_plan[last+LAT_LAST_TO_NEW+column] = commands[column];
      new_plan[last+LAT_LAST_TO_NEW+column] = new_bus;
      retire_ctx_expect[last+LAT_LAST_TO_RETIRE+column] = commands[column];
      app_expect[last+LAT_LAST_TO_RETIRE+column] = app_new_bus;
      hd_old_expect[last+LAT_LAST_TO_RETIRE+column] = hd_old_bus;
      hd_new_expect[last+LAT_LAST_TO_RETIRE+column] = hd_new_bus;
      retire_where[last+LAT_LAST_TO_RETIRE+column] = '{number: number, column: column};
    end
    drain_time = last + LAT_LAST_TO_RETIRE + NB_COLS;
    watchdog_limit = drain_time + 4 * DRAIN_CYCLES;
  endtask

  // One attempt: the start pulse with its offset, then iterations of three
  // layers of one or two groups, after the previous attempt has drained
  task automatic plan_attempt(input int offset, input case_t kinds[$]);
    longint start;
    seq_t seq;
    group_t index;
    case_t kind;
    int groups;

    start = plan_time > drain_time + 1 ? plan_time : drain_time + 1;
    if (start < cycle + 2) start = cycle + 2;
    start_plan[start] = msg_t'(offset);
    plan_time = start + 1 + below(2);
    seq = seq_t'(group_count);
    for (int iteration = 0; iteration < ITERATIONS; iteration++) begin
      for (int layer = 0; layer < NB_ROWS; layer++) begin
        groups = 1 + below(2);
        index  = group_t'(below(GROUPS));
        for (int k = 0; k < groups; k++) begin
          kind = kinds[below(kinds.size())];
          plan_group(kind, layer_t'(layer), index, seq, iteration == 0, offset);
          index = group_t'((int'(index) + 1) % GROUPS);
        end
        seq++;
      end
    end
  endtask

  // Comparisons
  function automatic void compare_lists(input where_t where, input issue_cmd_t command,
                                        input v2c_t [P-1:0] expected);
    if (vnu_cnu_cmd !== command) begin
      mismatch("vnu_cnu_cmd", where, -1, "cmd", longint'(command), longint'(vnu_cnu_cmd));
    end
    for (int lane = 0; lane < P; lane++) begin
      if ($isunknown(vnu_cnu_list[lane])) begin
        mismatch("vnu_cnu_list", where, lane, "known", 1, 0);
        continue;
      end
      if (vnu_cnu_list[lane].hd != expected[lane].hd) begin
        mismatch("vnu_cnu_list", where, lane, "hd", expected[lane].hd, vnu_cnu_list[lane].hd);
      end
      for (int k = 0; k < N_M; k++) begin
        if (vnu_cnu_list[lane].entry[k].eta != expected[lane].entry[k].eta) begin
          mismatch("vnu_cnu_list", where, lane, $sformatf("entry[%0d].eta", k),
                   expected[lane].entry[k].eta, vnu_cnu_list[lane].entry[k].eta);
        end
        if (vnu_cnu_list[lane].entry[k].value != expected[lane].entry[k].value) begin
          mismatch("vnu_cnu_list", where, lane, $sformatf("entry[%0d].value", k),
                   expected[lane].entry[k].value, vnu_cnu_list[lane].entry[k].value);
        end
      end
      if (vnu_cnu_list[lane].fill != expected[lane].fill) begin
        mismatch("vnu_cnu_list", where, lane, "fill", expected[lane].fill, vnu_cnu_list[lane].fill);
      end
    end
  endfunction

  function automatic void compare_retire(input longint now);
    where_t where;
    where = retire_where[now];
    if (vnu_mem_ctx !== retire_ctx_expect[now]) begin
      mismatch("vnu_mem_ctx", where, -1, "ctx", longint'(retire_ctx_expect[now]),
               longint'(vnu_mem_ctx));
    end
    if (vnu_hd_ctx !== retire_ctx_expect[now]) begin
      mismatch("vnu_hd_ctx", where, -1, "ctx", longint'(retire_ctx_expect[now]),
               longint'(vnu_hd_ctx));
    end
    for (int lane = 0; lane < P; lane++) begin
      for (int x = 0; x < 16; x++) begin
        if (vnu_mem_app[lane][x] !== app_expect[now][lane][x]) begin
          mismatch("vnu_mem_app", where, lane, $sformatf("app[%0d]", x), app_expect[now][lane][x],
                   vnu_mem_app[lane][x]);
        end
      end
      if (vnu_hd_old[lane] !== hd_old_expect[now][lane]) begin
        mismatch("vnu_hd_old", where, lane, "hd", hd_old_expect[now][lane], vnu_hd_old[lane]);
      end
      if (vnu_hd_new[lane] !== hd_new_expect[now][lane]) begin
        mismatch("vnu_hd_new", where, lane, "hd", hd_new_expect[now][lane], vnu_hd_new[lane]);
      end
    end
  endfunction

  // Outputs seen during one cycle
  function automatic void check_outputs(input longint now);
    if (in_reset) begin
      if (vnu_cnu_valid !== 1'b0 || vnu_mem_valid !== 1'b0 || vnu_hd_valid !== 1'b0) begin
        protocol_error("output valid not low in reset");
      end
      return;
    end
    if (!checking) return;

    // V2C lists
    if (list_expect.exists(now)) begin
      if (vnu_cnu_valid !== 1'b1) begin
        mismatch("vnu_cnu", list_where[now], -1, "valid", 1, vnu_cnu_valid);
      end else begin
        compare_lists(list_where[now], list_cmd_expect[now], list_expect[now]);
      end
      list_expect.delete(now);
      list_cmd_expect.delete(now);
      list_where.delete(now);
    end else if (vnu_cnu_valid !== 1'b0) begin
      protocol_error($sformatf("vnu_cnu_valid is %b with no command", vnu_cnu_valid));
    end

    // APP update and hard decisions
    if (app_expect.exists(now)) begin
      if (vnu_mem_valid !== 1'b1 || vnu_hd_valid !== 1'b1) begin
        mismatch("vnu_mem", retire_where[now], -1, "valid", 3, {vnu_mem_valid, vnu_hd_valid});
      end else begin
        compare_retire(now);
      end
      app_expect.delete(now);
      retire_ctx_expect.delete(now);
      hd_old_expect.delete(now);
      hd_new_expect.delete(now);
      retire_where.delete(now);
    end else if (vnu_mem_valid !== 1'b0 || vnu_hd_valid !== 1'b0) begin
      protocol_error(
          $sformatf(
          "vnu_mem_valid %b vnu_hd_valid %b outside an output phase", vnu_mem_valid, vnu_hd_valid));
    end
  endfunction

  // Inputs for one cycle, junk on every idle bus
  task automatic drive_inputs(input longint now);
    logic [JUNK_W-1:0] bits;
    bit issue;
    bit retire;

    bits = junk();
    term_vnu_start  <= start_plan.exists(now);
    term_vnu_offset <= start_plan.exists(now) ? start_plan[now] : bits[W_M-1:0];
    start_plan.delete(now);

    issue = mem_cmd_plan.exists(now);
    mem_vnu_valid <= issue;
    cnu_vnu_old_valid <= issue;
    bits = junk();
    mem_vnu_cmd <= issue ? mem_cmd_plan[now] : bits[$bits(issue_cmd_t)-1:0];
    bits = junk();
    mem_vnu_app <= issue ? mem_app_plan[now] : bits[APP_BUS_W-1:0];
    bits = junk();
    mem_vnu_ch_hd <= issue ? mem_hd_plan[now] : bits[$bits(mem_vnu_ch_hd)-1:0];
    bits = junk();
    cnu_vnu_old <= issue ? old_plan[now] : bits[C2V_BUS_W-1:0];
    mem_cmd_plan.delete(now);
    mem_app_plan.delete(now);
    mem_hd_plan.delete(now);
    old_plan.delete(now);

    retire = new_plan.exists(now);
    bits   = junk();
    cnu_vnu_new_valid <= retire;
    cnu_vnu_new_ctx   <= retire ? new_ctx_plan[now] : bits[$bits(issue_cmd_t)-1:0];
    bits = junk();
    cnu_vnu_new <= retire ? new_plan[now] : bits[C2V_BUS_W-1:0];
    new_plan.delete(now);
    new_ctx_plan.delete(now);
  endtask

  always @(posedge clk) begin
    check_outputs(cycle);
    drive_inputs(cycle + 1);
    if (cycle + 1 > watchdog_limit) test_fail("watchdog");
    cycle <= cycle + 1;
  end

  function automatic bit plans_empty();
    return start_plan.size() == 0 && mem_cmd_plan.size() == 0 && new_plan.size() == 0 &&
        list_expect.size() == 0 && app_expect.size() == 0;
  endfunction

  function automatic void clear_plans();
    start_plan.delete();
    mem_cmd_plan.delete();
    mem_app_plan.delete();
    mem_hd_plan.delete();
    old_plan.delete();
    new_ctx_plan.delete();
    new_plan.delete();
    list_cmd_expect.delete();
    list_expect.delete();
    list_where.delete();
    retire_ctx_expect.delete();
    app_expect.delete();
    hd_old_expect.delete();
    hd_new_expect.delete();
    retire_where.delete();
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

  initial begin
    case_t every_case[$];
    case_t one_case[$];
    int offsets[$];
    int pick;
    cover_t cover_class;

    checking = 1'b0;
    errors = 0;
    group_count = 0;
    drain_time = 0;
    watchdog_limit = 100_000;
    junk_state = 64'h2545_F491_4F6C_DD1D;
    foreach (cover_count[k]) cover_count[k] = 0;
    foreach (bank_free[k]) bank_free[k] = 0;
    rst_n = 1'b1;
    term_vnu_start = 1'b0;
    term_vnu_offset = '0;
    mem_vnu_valid = 1'b0;
    mem_vnu_cmd = '0;
    mem_vnu_app = '0;
    mem_vnu_ch_hd = '0;
    cnu_vnu_old_valid = 1'b0;
    cnu_vnu_old = '0;
    cnu_vnu_new_valid = 1'b0;
    cnu_vnu_new_ctx = '0;
    cnu_vnu_new = '0;

    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ATTEMPTS=%d", attempts)) attempts = DEFAULT_ATTEMPTS;
    cfg_name = $sformatf("Z%0d_P%0d_NM%0d_WM%0d", Z, P, N_M, W_M);
    $display("unit brd_vnu cfg %s seed %0d NB_COLS %0d", cfg_name, seed, NB_COLS);
    check_size("Z", Z);
    check_size("P", P);
    check_size("N_M", N_M);
    check_size("W_M", W_M);
    if (brd_unit_init(N_M, W_M) != 0) test_fail("model refused the configuration");
    brd_unit_seed(seed);
    for (int a = 0; a < 16; a++) begin
      for (int b = 0; b < 16; b++) gf_product[a][b] = brd_unit_gf_mul(a, b);
    end

    // The first attempts take one case each, the rest mix them all
    for (int k = 0; k < NUM_CASES; k++) every_case.push_back(case_t'(k));
    offsets = '{0, MSG_MAX, DEFAULT_OFFSET, 1, MSG_MAX - 1};

    // Reset, asserted at time 1 so that a falling edge reaches every flop
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    checking  = 1'b1;
    plan_time = cycle + 1;

    for (int attempt = 0; attempt < attempts; attempt++) begin
      if (attempt < NUM_CASES) begin
        one_case = '{case_t'(attempt)};
        plan_attempt(offsets[attempt%offsets.size()], one_case);
      end else begin
        plan_attempt(chance(50) ? below(4) : below(MSG_MAX + 1), every_case);
      end
      run_plans();
    end

    // Reset in the middle of an attempt, then a start and an attempt from the
    // first cycle out of reset
    plan_time = cycle + 2;
    plan_attempt(below(MSG_MAX + 1), every_case);
    pick = below(2 * NB_COLS + LAT_LAST_TO_RETIRE);
    repeat (pick + 3) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    clear_plans();
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    plan_time  = cycle + 1;
    drain_time = 0;
    foreach (bank_free[k]) bank_free[k] = 0;
    plan_attempt(below(MSG_MAX + 1), every_case);
    run_plans();

    // Cover classes
    for (int k = 0; k < NUM_COVERS; k++) begin
      cover_class = cover_t'(k);
      $display("cover %s %0d", cover_class.name(), cover_count[k]);
      if (cover_count[k] == 0) begin
        errors++;
        $display("COVER unit brd_vnu cfg %s seed %0d: class %s never seen", cfg_name, seed,
                 cover_class.name());
      end
    end
    if (errors != 0) test_fail($sformatf("%0d errors", errors));
    $display("unit brd_vnu cfg %s seed %0d: %0d groups, %0d cycles", cfg_name, seed, group_count,
             cycle);
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endmodule
