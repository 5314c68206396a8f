// Unit testbench of brd_det_engine against the windowed detector of the C model
module brd_det_engine_tb;
  import brd_det_pkg::*;
  import brd_det_tb_cfg_pkg::*;

  `include "brd_det_dpi.svh"

  // Bench arithmetic runs in int and reads narrow fields through int values,
  // so widened operands and partly used ints are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SAMPLE_W = CFG_SAMPLE_W;
  localparam int W = CFG_W;
  localparam int A = CFG_A;
  // The engine never sees the sector size, so sectors are capped at 32
  // windows to keep runs short.
  localparam int N_BITS = (CFG_N_BITS < 32 * W) ? CFG_N_BITS : 32 * W;
  localparam int DATA_W = SAMPLES_PER_BEAT * SAMPLE_W;
  localparam int PRE_ROWS = pre_samples(A) / SAMPLES_PER_BEAT;
  localparam int CORE_ROWS = W / SAMPLES_PER_BEAT;
  localparam int ROWS = slot_rows(W, A);
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int MODEL_ENGINES = 2;
  localparam int MODEL_BUFFERS = 16;
  localparam int WATCHDOG_CYCLES = 60 * (W + A) + 5000;
  localparam int PLAN_AHEAD_ITEMS = 4 * ROWS;
  localparam int DEFAULT_SECTORS = 8;
  localparam int KIND_RANDOM = 0;
  localparam int KIND_ASPERITY = 2;
  localparam int KIND_DROPOUT = 3;

  // Ports
  logic clk;
  logic rst_n;
  logic in_engine_wr_en;
  logic in_engine_wr_slot;
  logic [ROW_W-1:0] in_engine_wr_row;
  logic [DATA_W-1:0] in_engine_wr_data;
  logic in_engine_open;
  logic in_engine_open_slot;
  brd_det_open_t in_engine_open_info;
  logic in_engine_close;
  logic in_engine_close_slot;
  brd_det_close_t in_engine_close_info;
  logic [1:0] engine_in_release;
  brd_det_params_t regs_engine_params[2];
  logic [1:0] engine_out_ready;
  brd_det_window_t [1:0] engine_out_window;
  logic out_engine_rd_en;
  logic out_engine_rd_slot;
  logic [BEATS_W-1:0] out_engine_rd_beat;
  logic [PAIR_W-1:0] engine_out_rd_data;
  logic out_engine_rd_done;

  brd_det_engine #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_engine_wr_en     (in_engine_wr_en),
      .in_engine_wr_slot   (in_engine_wr_slot),
      .in_engine_wr_row    (in_engine_wr_row),
      .in_engine_wr_data   (in_engine_wr_data),
      .in_engine_open      (in_engine_open),
      .in_engine_open_slot (in_engine_open_slot),
      .in_engine_open_info (in_engine_open_info),
      .in_engine_close     (in_engine_close),
      .in_engine_close_slot(in_engine_close_slot),
      .in_engine_close_info(in_engine_close_info),
      .engine_in_release   (engine_in_release),
      .regs_engine_params  (regs_engine_params),
      .engine_out_ready    (engine_out_ready),
      .engine_out_window   (engine_out_window),
      .out_engine_rd_en    (out_engine_rd_en),
      .out_engine_rd_slot  (out_engine_rd_slot),
      .out_engine_rd_beat  (out_engine_rd_beat),
      .engine_out_rd_data  (engine_out_rd_data),
      .out_engine_rd_done  (out_engine_rd_done)
  );

  typedef enum int {
    GAP_BURST,
    GAP_PACED,
    GAP_RANDOM,
    GAP_MIXED
  } gap_mode_t;

  typedef enum int {
    READ_FAST,
    READ_RANDOM,
    READ_SLOW
  } read_mode_t;

  typedef enum int {
    OUT_EMPTY,
    OUT_FULL,
    OUT_DRAINING
  } out_state_t;

  typedef enum int {
    READER_WAIT,
    READER_READ,
    READER_DONE
  } reader_state_t;

  typedef enum int {
    COVER_FIRST,
    COVER_BANK0,
    COVER_BANK1,
    COVER_ONE_BEAT,
    COVER_SHORTER_THAN_A,
    COVER_POST_CUT,
    COVER_FIRST_LAST,
    COVER_NO_TLAST,
    COVER_STALE_PRE_ROWS,
    COVER_SATURATED,
    COVER_DROPOUT,
    COVER_OPEN_WITH_WRITE,
    COVER_CLOSE_WITH_WRITE,
    COVER_OPEN_CLOSE_ONE_CYCLE,
    COVER_SLOT_WAIT,
    COVER_WRITE_AFTER_RELEASE,
    COVER_OUTPUT_FULL,
    COVER_PARAM_SWAP,
    COVER_RESET,
    NUM_COVERS
  } cover_t;

  typedef struct {
    int  length;
    bit  tlast;
    bit  bank;
    int  kind;
    int  snr;
    gap_mode_t gap_mode;
  } sector_spec_t;

  typedef struct {
    int        sector;
    int        j;
    int        g;
    bit        slot;
    bit        phantom;
    bit        first;
    bit        last;
    bit        tlast;
    bit        bank;
    int        model_set;
    int        tag;
    int        core_beats;
    int        post_samples;
    bit        saturated;
    bit        dropout;
    gap_mode_t gap_mode;
    bit        claim_planned;
    bit        opened;
    bit        closed;
    bit        released;
    longint    open_cycle;
    longint    close_cycle;
    longint    ready_cycle;
  } window_t;

  // One cycle of the slicer's side of the port
  typedef struct {
    int              gap;
    int              claim;
    bit              write;
    int              write_window;
    int              write_row;
    logic [DATA_W-1:0] write_data;
    int              open;
    int              close;
    int              params_bank;
    int              params_set;
  } item_t;

  typedef struct {
    longint due;
    int     window;
    int     beat;
  } read_t;

  // Metrics of one boundary, each state's less state 0's modulo 2^PM_W
  typedef logic [PM_W-1:0] metric_t;
  typedef metric_t metric_set_t[NUM_STATES];

  // Run options and results
  int seed;
  string test_name;
  string current_test;
  string cfg_name;
  int sectors;
  int engines;
  int engine_index;
  int errors;
  int cover_count[NUM_COVERS];
  longint cycle;
  longint progress_cycle;
  bit running;
  longint unsigned stimulus_state;
  longint unsigned junk_state;

  // Model state
  brd_det_params_t set_params[8];
  int bank_set[2];
  int next_buffer;

  // Plan
  window_t windows[int];
  logic [PAIR_W-1:0] expected_pair[longint];
  metric_set_t expected_alpha[longint];
  metric_set_t expected_beta[longint];
  int forward_queue[$];
  int backward_queue[$];
  int alpha_count[int];
  int beta_count[int];
  longint alpha_checked;
  longint beta_checked;
  item_t items[$];
  int read_queue[$];
  int window_count;
  int sector_count;
  int g_next;
  int local_windows;
  int pending_open;
  bit join_all;
  int open_join_percent;

  // Port state as the bench sees it
  int owner[2];
  longint release_cycle[2];
  int opened_window[int];
  out_state_t out_state[2];
  int out_window[2];
  int in_flight[2];
  int unreleased;
  read_t pending_reads[$];
  int writer_wait;
  reader_state_t reader_state;
  read_mode_t read_mode;
  int reader_wait;
  int reader_gap;
  int reader_beat;
  bit x_reported;
  bit trace;

  // Clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Random numbers
  function automatic int unsigned next_random(inout longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[47:16];
  endfunction

  function automatic int below(input int bound);
    return (bound <= 1) ? 0 : int'(next_random(stimulus_state) % bound);
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  function automatic logic [31:0] junk();
    return next_random(junk_state);
  endfunction

  // Failure reports
  function automatic void report(input string kind, input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("%s unit brd_det_engine cfg %s seed %0d test %s cycle %0d: %s", kind, cfg_name, seed,
               current_test, cycle, message);
    end
  endfunction

  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (unit brd_det_engine cfg %s seed %0d test %s cycle %0d)", reason,
             cfg_name, seed, current_test, cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic string window_name(input int id);
    return $sformatf("sector %0d window %0d (g %0d, slot %0d, bank %0d, beats %0d, post %0d%s%s)",
                     windows[id].sector, windows[id].j, windows[id].g, windows[id].slot,
                     windows[id].bank, windows[id].core_beats, windows[id].post_samples,
                     windows[id].first ? ", first" : "", windows[id].last ? ", last" : "");
  endfunction

  // Model access
  function automatic brd_det_params_t read_set(input int set);
    brd_det_params_t params;
    int word;
    word = brd_det_dpi_param_read(set, REG_GAIN);
    params.gain = word[GAIN_W-1:0];
    params.gain_shift = word[8+:GAIN_SHIFT_W];
    for (int c = 0; c < NUM_SETS; c++) begin
      word = brd_det_dpi_param_read(set, REG_SET_BASE + 4 * c);
      for (int tap = 0; tap < NUM_TAPS; tap++) params.coef[c][tap] = word[8*tap+:COEF_W];
      params.bias[c] = word[24+:BIAS_W];
    end
    for (int p = 0; p < NUM_BRANCHES; p++) begin
      word = brd_det_dpi_param_read(set, REG_MEAN_BASE + 4 * p);
      params.mean[p] = word[MEAN_W-1:0];
    end
    return params;
  endfunction

  function automatic longint metric_key(input int id, input int local_symbol);
    return longint'(id) * 512 + local_symbol;
  endfunction

  function automatic logic [PAIR_W-1:0] model_pair(input int buffer, input int beat);
    int words[6];
    logic [OUT_DATA_W-1:0] bits;
    brd_det_dpi_beat(buffer, beat, words);
    for (int k = 0; k < 6; k++) bits[32*k+:32] = words[k];
    return {bits[OUT_DATA_W-3-:SYMBOL_W], bits[SYMBOL_W-1:0]};
  endfunction

  function automatic metric_set_t to_differences(input metric_t metric[NUM_STATES]);
    metric_set_t differences;
    foreach (metric[v]) differences[v] = metric[v] - metric[0];
    return differences;
  endfunction

  // Alpha and beta of every symbol of a window, taken now because the
  // model's buffer is reused before the engine reaches the window
  function automatic void plan_metrics(input int id, input int buffer, input int first_symbol);
    int alpha[NUM_STATES];
    int beta[NUM_STATES];
    metric_t alpha_metric[NUM_STATES];
    metric_t beta_metric[NUM_STATES];
    longint key;
    for (int local_symbol = 0; local_symbol < 2 * windows[id].core_beats; local_symbol++) begin
      brd_det_dpi_metrics(buffer, first_symbol + local_symbol, alpha, beta);
      foreach (alpha[v]) begin
        alpha_metric[v] = alpha[v][PM_W-1:0];
        beta_metric[v]  = beta[v][PM_W-1:0];
      end
      key = metric_key(id, local_symbol);
      expected_alpha[key] = to_differences(alpha_metric);
      expected_beta[key]  = to_differences(beta_metric);
    end
    alpha_count[id] = 0;
    beta_count[id]  = 0;
  endfunction

  function automatic int draw_gap(input gap_mode_t mode);
    int pick;
    case (mode)
      GAP_BURST: return 0;
      // About the forward pass's own pace of 8 cycles a row
      GAP_PACED: return 6 + below(4);
      default: begin
        pick = below(100);
        if (pick < 50) return 0;
        if (pick < 90) return below(12);
        return 20 + below(60);
      end
    endcase
  endfunction

  function automatic int draw_read_gap();
    int pick;
    case (read_mode)
      READ_FAST: return 0;
      READ_SLOW: return 12 + below(30);
      default: begin
        pick = below(100);
        if (pick < 60) return 0;
        if (pick < 90) return below(4);
        return 10 + below(30);
      end
    endcase
  endfunction

  // Plan of the slicer's writes
  function automatic item_t empty_item();
    item_t item;
    item.gap = 0;
    item.claim = -1;
    item.write = 1'b0;
    item.write_window = -1;
    item.write_row = 0;
    item.write_data = '0;
    item.open = -1;
    item.close = -1;
    item.params_bank = -1;
    item.params_set = 0;
    return item;
  endfunction

  function automatic int claim_for(input int id);
    if (windows[id].claim_planned) return -1;
    windows[id].claim_planned = 1'b1;
    return id;
  endfunction

  function automatic void add_open(input int id);
    item_t item;
    if (join_all || chance(open_join_percent)) begin
      pending_open = id;
      return;
    end
    item = empty_item();
    item.gap = draw_gap(windows[id].gap_mode);
    item.claim = claim_for(id);
    item.open = id;
    items.push_back(item);
  endfunction

  function automatic void add_write(input int id, input int row, input logic [DATA_W-1:0] data);
    item_t item;
    item = empty_item();
    item.gap = draw_gap(windows[id].gap_mode);
    item.claim = claim_for(id);
    item.write = 1'b1;
    item.write_window = id;
    item.write_row = row;
    item.write_data = data;
    if (pending_open >= 0) begin
      item.open = pending_open;
      pending_open = -1;
    end
    items.push_back(item);
  endfunction

  // A close joins the last planned cycle unless that cycle takes the slot
  // the close is about to free, which would wait on itself.
  function automatic void add_close(input int id);
    item_t item;
    bit joinable;
    joinable = items.size() > 0;
    if (joinable) begin
      joinable = items[$].close < 0 && items[$].params_bank < 0;
      if (items[$].claim >= 0 && items[$].claim != id &&
          windows[items[$].claim].slot == windows[id].slot) begin
        joinable = 1'b0;
      end
    end
    if (joinable && (join_all || chance(50))) begin
      items[$].close = id;
      return;
    end
    item = empty_item();
    item.gap = draw_gap(windows[id].gap_mode);
    item.close = id;
    items.push_back(item);
  endfunction

  function automatic void add_params(input int bank, input int set);
    item_t item;
    item = empty_item();
    item.params_bank = bank;
    item.params_set = set;
    items.push_back(item);
    bank_set[bank] = set;
  endfunction

  function automatic gap_mode_t window_gap_mode(input gap_mode_t mode);
    if (mode != GAP_MIXED) return mode;
    return gap_mode_t'(below(3));
  endfunction

  // Windows of one sector for this engine, written beat by beat as the
  // slicer would, with the writes of one beat in separate cycles.
  function automatic void plan_sector(input sector_spec_t spec);
    int sector;
    int buffer;
    int beats;
    int window_total;
    int set;
    int status;
    int first_g;
    int tail;
    int last_j;
    int dropout_start;
    int ids[];
    logic [DATA_W-1:0] rows[];
    window_t window;
    int id;
    int j;

    sector = sector_count++;
    buffer = next_buffer;
    next_buffer = (next_buffer + 1) % MODEL_BUFFERS;
    beats = spec.length / SAMPLES_PER_BEAT;
    window_total = (spec.length + W - 1) / W;
    set = bank_set[spec.bank];
    first_g = g_next;

    // Samples and expected output from the model
    status = brd_det_dpi_channel(buffer, seed * 1000 + sector, spec.snr, spec.length,
                                 spec.kind == KIND_DROPOUT ? KIND_RANDOM : spec.kind);
    if (status != 0) test_fail($sformatf("model refused sector %0d (status %0d)", sector, status));

    // A dropout zeroes the forward acquisition of every window from a random
    // offset on, and the first symbol of the core. Zero samples fit both
    // phases of the alternating pattern equally, so the two never merge there
    // and alpha keeps what the samples ahead of the dropout made of it.
    if (spec.kind == KIND_DROPOUT) begin
      for (int index = 1; index * W < spec.length; index++) begin
        dropout_start = index * W - A + 1 + below(A / 2);
        for (int k = dropout_start; k < index * W + BITS_PER_SYMBOL; k++) begin
          if (k < spec.length) brd_det_dpi_set_sample(buffer, k, 0);
        end
      end
    end
    rows = new[beats];
    for (int b = 0; b < beats; b++) begin
      for (int i = 0; i < SAMPLES_PER_BEAT; i++) begin
        rows[b][SAMPLE_W*i+:SAMPLE_W] = SAMPLE_W'(brd_det_dpi_sample(buffer, SAMPLES_PER_BEAT * b + i));
      end
    end
    status = brd_det_dpi_detect(buffer, set, spec.length);
    if (status != beats) test_fail($sformatf("model detect gave %0d beats for %0d", status, beats));

    // This engine's windows, then the one whose pre rows outrun the sector
    ids = new[window_total + 1];
    for (int index = 0; index <= window_total; index++) begin
      ids[index] = -1;
      if ((first_g + index) % engines != engine_index) continue;
      if (index == window_total) begin
        if (index * W >= N_BITS || beats <= index * CORE_ROWS - PRE_ROWS) continue;
      end
      window.sector = sector;
      window.j = index;
      window.g = first_g + index;
      window.slot = local_windows % 2;
      window.phantom = index == window_total;
      window.first = index == 0;
      window.last = index == window_total - 1;
      window.tlast = window.last && spec.tlast;
      window.bank = spec.bank;
      window.model_set = set;
      window.tag = int'(junk()) & 16'hFFFF;
      window.core_beats = window.last ? beats - index * CORE_ROWS : CORE_ROWS;
      window.post_samples = 0;
      window.saturated = spec.kind == KIND_ASPERITY;
      window.dropout = spec.kind == KIND_DROPOUT && index > 0;
      window.gap_mode = window_gap_mode(spec.gap_mode);
      window.claim_planned = 1'b0;
      window.opened = 1'b0;
      window.closed = 1'b0;
      window.released = 1'b0;
      window.open_cycle = 0;
      window.close_cycle = 0;
      window.ready_cycle = 0;
      id = window_count++;
      windows[id] = window;
      ids[index] = id;
      if (window.phantom) continue;
      local_windows++;
      for (int k = 0; k < window.core_beats; k++) begin
        expected_pair[longint'(id) * 256 + k] = model_pair(buffer, index * CORE_ROWS + k);
      end
      plan_metrics(id, buffer, index * W / BITS_PER_SYMBOL);
      read_queue.push_back(id);
      forward_queue.push_back(id);
      backward_queue.push_back(id);
    end

    // Beats in sector order
    for (int b = 0; b < beats; b++) begin
      j = b / CORE_ROWS;
      if (ids[j] >= 0) begin
        if (b == j * CORE_ROWS) add_open(ids[j]);
        add_write(ids[j], PRE_ROWS + b - j * CORE_ROWS, rows[b]);
      end
      if (j >= 1 && SAMPLES_PER_BEAT * b < j * W + A && ids[j-1] >= 0) begin
        add_write(ids[j-1], PRE_ROWS + CORE_ROWS + b - j * CORE_ROWS, rows[b]);
        if (j * W + A <= SAMPLES_PER_BEAT * (b + 1)) begin
          windows[ids[j-1]].post_samples = A;
          add_close(ids[j-1]);
        end
      end
      if ((j + 1) * W < N_BITS && b >= (j + 1) * CORE_ROWS - PRE_ROWS && ids[j+1] >= 0) begin
        add_write(ids[j+1], b - ((j + 1) * CORE_ROWS - PRE_ROWS), rows[b]);
      end
    end

    // Sector end
    last_j = window_total - 1;
    tail = spec.length - last_j * W;
    if (last_j >= 1 && tail < A && ids[last_j-1] >= 0) begin
      windows[ids[last_j-1]].post_samples = tail;
      add_close(ids[last_j-1]);
    end
    if (ids[last_j] >= 0) add_close(ids[last_j]);
    g_next += window_total;
  endfunction

  // Port monitor, for the cycle that ends at this edge
  function automatic void check_window_record(input int slot, input int id);
    brd_det_window_t expected;
    expected.tag = windows[id].tag[TAG_W-1:0];
    expected.beats = windows[id].core_beats;
    expected.last = windows[id].last;
    expected.tlast = windows[id].tlast;
    expected.bank = windows[id].bank;
    if (engine_out_window[slot] !== expected) begin
      report("MISMATCH", $sformatf("%s output slot record expected %h seen %h", window_name(id),
                                   expected, engine_out_window[slot]));
    end
  endfunction

  function automatic int next_read_in_slot(input int slot);
    foreach (read_queue[k]) begin
      if (windows[read_queue[k]].slot == slot) return read_queue[k];
    end
    return -1;
  endfunction

  function automatic void check_release(input int slot);
    int id;
    if (owner[slot] < 0 || !opened_window.exists(owner[slot])) begin
      report("PROTOCOL", $sformatf("sample slot %0d released with no open window in it", slot));
      return;
    end
    id = opened_window[owner[slot]];
    if (!windows[id].closed || cycle <= windows[id].close_cycle) begin
      report("PROTOCOL", $sformatf("%s released before its close", window_name(id)));
    end
    windows[id].released = 1'b1;
    if (trace) $display("trace %0d: release %s", cycle, window_name(id));
    opened_window.delete(owner[slot]);
    owner[slot] = -1;
    release_cycle[slot] = cycle;
    unreleased--;
    progress_cycle = cycle;
  endfunction

  function automatic void check_ready(input int slot);
    int id;
    case (out_state[slot])
      OUT_EMPTY: begin
        if (engine_out_ready[slot]) begin
          id = next_read_in_slot(slot);
          if (id < 0) begin
            report("PROTOCOL", $sformatf("output slot %0d ready with no window expected", slot));
            return;
          end
          if (!windows[id].closed || cycle <= windows[id].close_cycle) begin
            report("PROTOCOL", $sformatf("%s ready before its close", window_name(id)));
          end
          windows[id].ready_cycle = cycle;
          if (trace) $display("trace %0d: ready %s", cycle, window_name(id));
          out_state[slot] = OUT_FULL;
          out_window[slot] = id;
          progress_cycle = cycle;
          check_window_record(slot, id);
        end
      end
      OUT_FULL: begin
        if (!engine_out_ready[slot]) begin
          report("PROTOCOL", $sformatf("%s ready dropped before its read was done",
                                       window_name(out_window[slot])));
          out_state[slot] = OUT_EMPTY;
        end else begin
          check_window_record(slot, out_window[slot]);
        end
      end
      default: begin
        if (engine_out_ready[slot]) begin
          report("PROTOCOL", $sformatf("output slot %0d still ready the cycle after its done",
                                       slot));
        end
        out_state[slot] = OUT_EMPTY;
      end
    endcase
  endfunction

  function automatic void check_read(input read_t read);
    logic [PAIR_W-1:0] expected;
    logic [SYMBOL_W-1:0] expected_symbol;
    logic [SYMBOL_W-1:0] seen_symbol;
    expected = expected_pair[longint'(read.window) * 256 + read.beat];
    if (engine_out_rd_data === expected) return;
    for (int half = 0; half < 2; half++) begin
      expected_symbol = expected[SYMBOL_W*half+:SYMBOL_W];
      seen_symbol = engine_out_rd_data[SYMBOL_W*half+:SYMBOL_W];
      if (seen_symbol !== expected_symbol) begin
        report("MISMATCH", $sformatf(
               "%s beat %0d symbol %0d: z expected %0d seen %0d, R(1..15) expected %h seen %h",
               window_name(read.window), read.beat, 2 * read.beat + half, expected_symbol[3:0],
               seen_symbol[3:0], expected_symbol[SYMBOL_W-1:4], seen_symbol[SYMBOL_W-1:4]));
      end
    end
  endfunction

  // Alpha as the forward unit writes it and beta as the backward unit hands
  // it to the soft output, against the model's at the same boundary
  function automatic void check_metrics(input string name, input int id, input int local_symbol,
                                        input metric_t seen_metric[NUM_STATES],
                                        input metric_set_t expected);
    metric_set_t seen;
    int wrong;
    int first_state;
    wrong = 0;
    first_state = -1;
    seen = to_differences(seen_metric);
    if (name == "alpha") alpha_checked++;
    else beta_checked++;
    foreach (seen[v]) begin
      if (seen[v] !== expected[v]) begin
        wrong++;
        if (first_state < 0) first_state = v;
      end
    end
    if (wrong == 0) return;
    report("MISMATCH", $sformatf("%s %s symbol %0d state %0d: expected %0d seen %0d (%0d wrong)",
                                 window_name(id), name, local_symbol, first_state,
                                 $signed(expected[first_state]), $signed(seen[first_state]),
                                 wrong));
  endfunction

  function automatic void monitor_alpha();
    int id;
    int local_symbol;
    metric_t seen[NUM_STATES];
    if (u_dut.u_fwd.alpha_wr_en !== 1'b1) return;
    if (forward_queue.size() == 0) begin
      report("PROTOCOL", "alpha written with no window in the forward pass");
      return;
    end
    id = forward_queue[0];
    local_symbol = alpha_count[id];
    alpha_count[id]++;
    if (u_dut.u_fwd.alpha_wr_slot !== windows[id].slot ||
        u_dut.u_fwd.alpha_wr_addr !== local_symbol) begin
      report("MISMATCH", $sformatf("%s alpha of symbol %0d written to slot %0d address %0d",
                                   window_name(id), local_symbol, u_dut.u_fwd.alpha_wr_slot,
                                   u_dut.u_fwd.alpha_wr_addr));
    end
    foreach (seen[v]) seen[v] = u_dut.u_fwd.alpha_wr_data[v];
    check_metrics("alpha", id, local_symbol, seen, expected_alpha[metric_key(id, local_symbol)]);
    expected_alpha.delete(metric_key(id, local_symbol));
    if (alpha_count[id] == 2 * windows[id].core_beats) void'(forward_queue.pop_front());
  endfunction

  // The backward unit hands the symbols of a window over last first
  function automatic void monitor_beta();
    int id;
    int local_symbol;
    metric_t seen[NUM_STATES];
    if (u_dut.u_bwd.soft_valid !== 1'b1) return;
    if (backward_queue.size() == 0) begin
      report("PROTOCOL", "beta handed over with no window in the backward pass");
      return;
    end
    id = backward_queue[0];
    local_symbol = 2 * windows[id].core_beats - 1 - beta_count[id];
    beta_count[id]++;
    if (u_dut.u_bwd.soft_slot !== windows[id].slot ||
        u_dut.u_bwd.soft_symbol !== local_symbol) begin
      report("MISMATCH", $sformatf("%s beta of symbol %0d handed over as slot %0d symbol %0d",
                                   window_name(id), local_symbol, u_dut.u_bwd.soft_slot,
                                   u_dut.u_bwd.soft_symbol));
    end
    foreach (seen[v]) seen[v] = u_dut.u_bwd.soft_beta[v];
    check_metrics("beta", id, local_symbol, seen, expected_beta[metric_key(id, local_symbol)]);
    expected_beta.delete(metric_key(id, local_symbol));
    if (local_symbol == 0) void'(backward_queue.pop_front());
  endfunction

  function automatic void monitor();
    int id;
    if ($isunknown(engine_in_release) || $isunknown(engine_out_ready)) begin
      if (!x_reported) report("PROTOCOL", "release or ready unknown out of reset");
      x_reported = 1'b1;
      return;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (engine_in_release[slot]) check_release(slot);
    end
    monitor_alpha();
    monitor_beta();
    while (pending_reads.size() > 0 && pending_reads[0].due <= cycle) begin
      check_read(pending_reads.pop_front());
      progress_cycle = cycle;
    end
    for (int slot = 0; slot < 2; slot++) check_ready(slot);
    if (out_engine_rd_done) out_state[out_engine_rd_slot] = OUT_DRAINING;

    // Backward pass held by two full output slots
    if (out_state[0] == OUT_FULL && out_state[1] == OUT_FULL && read_queue.size() >= 3) begin
      id = read_queue[2];
      if (windows[id].closed && cycle - windows[id].close_cycle > 2 * (W + A)) begin
        cover_count[COVER_OUTPUT_FULL]++;
      end
    end
  endfunction

  // Slicer side of the port
  function automatic void idle_writer();
    logic [31:0] bits;
    logic [DATA_W+31:0] data;
    in_engine_wr_en <= 1'b0;
    in_engine_open <= 1'b0;
    in_engine_close <= 1'b0;
    bits = junk();
    in_engine_wr_slot <= bits[0];
    in_engine_open_slot <= bits[1];
    in_engine_close_slot <= bits[2];
    in_engine_wr_row <= bits[31:24];
    for (int k = 0; k < DATA_W; k += 32) data[k+:32] = junk();
    in_engine_wr_data <= data[DATA_W-1:0];
    in_engine_open_info <= {junk(), junk()};
    in_engine_close_info <= {junk(), junk()};
  endfunction

  function automatic void count_window_covers(input int id);
    if (windows[id].first) cover_count[COVER_FIRST]++;
    if (windows[id].bank) cover_count[COVER_BANK1]++;
    else cover_count[COVER_BANK0]++;
    if (windows[id].core_beats == 1) cover_count[COVER_ONE_BEAT]++;
    if (SAMPLES_PER_BEAT * windows[id].core_beats < A) cover_count[COVER_SHORTER_THAN_A]++;
    if (!windows[id].last && windows[id].post_samples < A) cover_count[COVER_POST_CUT]++;
    if (windows[id].first && windows[id].last) cover_count[COVER_FIRST_LAST]++;
    if (windows[id].last && !windows[id].tlast) cover_count[COVER_NO_TLAST]++;
    if (windows[id].saturated) cover_count[COVER_SATURATED]++;
    if (windows[id].dropout) cover_count[COVER_DROPOUT]++;
  endfunction

  function automatic void drive_writer();
    item_t item;
    window_t window;
    brd_det_open_t open_info;
    brd_det_close_t close_info;
    idle_writer();
    if (items.size() == 0) return;
    item = items[0];
    if (writer_wait < item.gap) begin
      writer_wait++;
      return;
    end

    // A bank is rewritten only once none of its windows is in flight
    if (item.params_bank >= 0) begin
      if (in_flight[item.params_bank] != 0) return;
      regs_engine_params[item.params_bank] <= set_params[item.params_set];
      cover_count[COVER_PARAM_SWAP]++;
      void'(items.pop_front());
      writer_wait = 0;
      return;
    end

    // The first write or open of a window waits for its sample slot
    if (item.claim >= 0) begin
      window = windows[item.claim];
      if (owner[window.slot] >= 0 && owner[window.slot] != window.g) begin
        cover_count[COVER_SLOT_WAIT]++;
        return;
      end
      if (owner[window.slot] == window.g) cover_count[COVER_STALE_PRE_ROWS]++;
      if (release_cycle[window.slot] == cycle) cover_count[COVER_WRITE_AFTER_RELEASE]++;
      owner[window.slot] = window.g;
    end

    if (item.write) begin
      in_engine_wr_en <= 1'b1;
      in_engine_wr_slot <= windows[item.write_window].slot;
      in_engine_wr_row <= item.write_row;
      in_engine_wr_data <= item.write_data;
    end
    if (item.open >= 0) begin
      open_info.tag = windows[item.open].tag[TAG_W-1:0];
      open_info.first = windows[item.open].first;
      open_info.bank = windows[item.open].bank;
      in_engine_open <= 1'b1;
      in_engine_open_slot <= windows[item.open].slot;
      in_engine_open_info <= open_info;
      windows[item.open].opened = 1'b1;
      windows[item.open].open_cycle = cycle + 1;
      opened_window[windows[item.open].g] = item.open;
      in_flight[windows[item.open].bank]++;
      unreleased++;
      if (item.write) cover_count[COVER_OPEN_WITH_WRITE]++;
    end
    if (item.close >= 0) begin
      close_info.core_beats = windows[item.close].core_beats;
      close_info.post_samples = windows[item.close].post_samples;
      close_info.last = windows[item.close].last;
      close_info.tlast = windows[item.close].tlast;
      in_engine_close <= 1'b1;
      in_engine_close_slot <= windows[item.close].slot;
      in_engine_close_info <= close_info;
      windows[item.close].closed = 1'b1;
      windows[item.close].close_cycle = cycle + 1;
      if (item.write) cover_count[COVER_CLOSE_WITH_WRITE]++;
      if (item.write && item.open == item.close) cover_count[COVER_OPEN_CLOSE_ONE_CYCLE]++;
    end
    if (trace) begin
      $display("trace %0d:%s%s%s", cycle + 1,
               item.write ? $sformatf(" write slot %0d row %0d", windows[item.write_window].slot,
                                      item.write_row) : "",
               item.open >= 0 ? $sformatf(" open %s", window_name(item.open)) : "",
               item.close >= 0 ? $sformatf(" close %s", window_name(item.close)) : "");
    end
    void'(items.pop_front());
    writer_wait = 0;
    progress_cycle = cycle;
  endfunction

  // Merge side of the port
  function automatic void drive_reader();
    logic [31:0] bits;
    int id;
    int symbols;
    read_t read;
    bits = junk();
    out_engine_rd_en <= 1'b0;
    out_engine_rd_done <= 1'b0;
    out_engine_rd_slot <= bits[0];
    out_engine_rd_beat <= bits[15:8];
    if (read_queue.size() == 0) return;
    id = read_queue[0];

    if (reader_state == READER_WAIT) begin
      if (out_state[windows[id].slot] != OUT_FULL || out_window[windows[id].slot] != id) return;
      reader_state = READER_READ;
      reader_beat = 0;
      reader_wait = 0;
      reader_gap = draw_read_gap();
    end

    if (reader_wait < reader_gap) begin
      reader_wait++;
      return;
    end
    reader_wait = 0;
    reader_gap = draw_read_gap();

    if (reader_state == READER_READ) begin
      out_engine_rd_en <= 1'b1;
      out_engine_rd_slot <= windows[id].slot;
      out_engine_rd_beat <= reader_beat;
      read.due = cycle + 2;
      read.window = id;
      read.beat = reader_beat;
      pending_reads.push_back(read);
      reader_beat++;
      if (reader_beat == windows[id].core_beats) begin
        reader_state = READER_DONE;
        if (read_mode != READ_SLOW) reader_gap = below(4) == 0 ? below(3) : 0;
        if (read_mode == READ_FAST) reader_gap = 0;
      end
      return;
    end

    symbols = 2 * windows[id].core_beats;
    if (alpha_count[id] != symbols || beta_count[id] != symbols) begin
      report("MISMATCH", $sformatf("%s read after %0d alpha writes and %0d beta hand-overs of %0d",
                                   window_name(id), alpha_count[id], beta_count[id], symbols));
    end
    alpha_count.delete(id);
    beta_count.delete(id);

    out_engine_rd_done <= 1'b1;
    out_engine_rd_slot <= windows[id].slot;
    in_flight[windows[id].bank]--;
    count_window_covers(id);
    void'(read_queue.pop_front());
    reader_state = READER_WAIT;
    progress_cycle = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n && running) monitor();
    if (running) begin
      drive_writer();
      drive_reader();
      if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
        test_fail($sformatf("watchdog: no progress for %0d cycles, %0d items and %0d windows left",
                            WATCHDOG_CYCLES, items.size(), read_queue.size()));
      end
    end else begin
      idle_writer();
      out_engine_rd_en <= 1'b0;
      out_engine_rd_done <= 1'b0;
    end
    cycle++;
  end

  // Bench state back to an empty engine
  function automatic void clear_state();
    items.delete();
    read_queue.delete();
    forward_queue.delete();
    backward_queue.delete();
    pending_reads.delete();
    opened_window.delete();
    pending_open = -1;
    join_all = 1'b0;
    g_next = 0;
    local_windows = 0;
    writer_wait = 0;
    reader_state = READER_WAIT;
    reader_wait = 0;
    reader_gap = 0;
    unreleased = 0;
    for (int slot = 0; slot < 2; slot++) begin
      owner[slot] = -1;
      release_cycle[slot] = -1;
      out_state[slot] = OUT_EMPTY;
      out_window[slot] = -1;
      in_flight[slot] = 0;
    end
  endfunction

  task automatic drain();
    while (items.size() > 0 || read_queue.size() > 0 || pending_reads.size() > 0 ||
           unreleased != 0 || out_state[0] != OUT_EMPTY || out_state[1] != OUT_EMPTY) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic feed(input sector_spec_t spec);
    while (items.size() > PLAN_AHEAD_ITEMS) @(posedge clk);
    plan_sector(spec);
  endtask

  // A new engine selection starts clean, so a slot held by pre rows of a
  // window that never opened is handed back first.
  task automatic select_engine(input int count, input int index);
    drain();
    engines = count;
    engine_index = index;
    for (int slot = 0; slot < 2; slot++) begin
      if (owner[slot] >= 0 && !opened_window.exists(owner[slot])) owner[slot] = -1;
    end
  endtask

  function automatic sector_spec_t make_spec(input int length, input bit tlast, input bit bank,
                                             input int kind, input gap_mode_t gap_mode);
    sector_spec_t spec;
    spec.length = length;
    spec.tlast = tlast;
    spec.bank = bank;
    spec.kind = kind;
    spec.snr = 900 + below(900);
    spec.gap_mode = gap_mode;
    return spec;
  endfunction

  function automatic sector_spec_t random_spec();
    int pick;
    int length;
    pick = below(100);
    if (pick < 35) length = 1 + below(3 * CORE_ROWS);
    else if (pick < 80) length = 1 + below(8 * CORE_ROWS);
    else length = 1 + below(SECTOR_BEATS);
    if (length > SECTOR_BEATS) length = SECTOR_BEATS;
    return make_spec(SAMPLES_PER_BEAT * length,
                     length < SECTOR_BEATS || chance(50), below(2),
                     chance(15) ? KIND_ASPERITY : KIND_RANDOM, GAP_MIXED);
  endfunction

  // Tests
  task automatic test_random();
    read_mode = READ_RANDOM;
    for (int k = 0; k < sectors; k++) feed(random_spec());
    drain();
  endtask

  // With more than one engine, one-beat sectors move the window count on
  // until window j of the next sector falls to this engine. Without them a
  // cover of the short test could land on another engine at every seed.
  task automatic align_window(input int j);
    while ((g_next + j) % engines != engine_index) begin
      feed(make_spec(SAMPLES_PER_BEAT, 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
    end
  endtask

  // The window of a short sector that its covers are about: the one cut
  // short by the sector end, or else the last
  function automatic int cover_window(input int length);
    int window_total;
    int tail;
    window_total = (length + W - 1) / W;
    tail = length - (window_total - 1) * W;
    return (window_total >= 2 && tail < A) ? window_total - 2 : window_total - 1;
  endfunction

  task automatic test_short();
    int lengths[$];
    read_mode = READ_RANDOM;

    // One-beat sector whose open, only write and close share a cycle
    align_window(0);
    join_all = 1'b1;
    feed(make_spec(SAMPLES_PER_BEAT, 1'b1, below(2), KIND_RANDOM, GAP_RANDOM));
    join_all = 1'b0;

    lengths.push_back(SAMPLES_PER_BEAT);
    lengths.push_back(W + SAMPLES_PER_BEAT);
    lengths.push_back(2 * W + SAMPLES_PER_BEAT * ((A - 1) / SAMPLES_PER_BEAT));
    lengths.push_back(2 * W + SAMPLES_PER_BEAT * ((A + SAMPLES_PER_BEAT - 1) / SAMPLES_PER_BEAT));
    lengths.push_back(3 * W);
    lengths.push_back(3 * W - SAMPLES_PER_BEAT);
    lengths.push_back(2 * W - SAMPLES_PER_BEAT * (PRE_ROWS - 1));
    foreach (lengths[k]) begin
      if (lengths[k] < SAMPLES_PER_BEAT || lengths[k] > N_BITS) continue;
      align_window(cover_window(lengths[k]));
      feed(make_spec(lengths[k], 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
      align_window(0);
      feed(make_spec(SAMPLES_PER_BEAT, 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
    end
    align_window(cover_window(N_BITS));
    feed(make_spec(N_BITS, 1'b0, below(2), KIND_RANDOM, GAP_MIXED));
    feed(make_spec(N_BITS - SAMPLES_PER_BEAT, 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
    drain();
  endtask

  task automatic test_first();
    int length;
    read_mode = READ_RANDOM;
    for (int k = 0; k < 2 * sectors; k++) begin
      // Lengths near a window multiple leave pre rows of a window that never opens
      length = chance(50) ? (1 + below(2)) * CORE_ROWS - below(PRE_ROWS) : 1 + below(2 * CORE_ROWS);
      feed(make_spec(SAMPLES_PER_BEAT * length, 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
    end
    drain();
  endtask

  task automatic test_samples(input int kind);
    read_mode = READ_RANDOM;
    for (int k = 0; k < 3; k++) begin
      feed(make_spec(SAMPLES_PER_BEAT * (2 * CORE_ROWS + below(4 * CORE_ROWS)), 1'b1, below(2),
                     kind, GAP_MIXED));
    end
    drain();
  endtask

  task automatic test_slow_reader();
    read_mode = READ_SLOW;
    for (int k = 0; k < 2; k++) begin
      feed(make_spec(SAMPLES_PER_BEAT * 6 * CORE_ROWS, 1'b1, below(2), KIND_RANDOM, GAP_BURST));
    end
    drain();
  endtask

  task automatic test_banks();
    read_mode = READ_RANDOM;
    feed(make_spec(SAMPLES_PER_BEAT * 3 * CORE_ROWS, 1'b1, 1'b0, KIND_RANDOM, GAP_MIXED));
    feed(make_spec(SAMPLES_PER_BEAT * 5 * CORE_ROWS, 1'b1, 1'b1, KIND_RANDOM, GAP_MIXED));
    add_params(0, 2);
    feed(make_spec(SAMPLES_PER_BEAT * 3 * CORE_ROWS, 1'b1, 1'b0, KIND_RANDOM, GAP_MIXED));
    feed(make_spec(SAMPLES_PER_BEAT * 2 * CORE_ROWS, 1'b1, 1'b1, KIND_RANDOM, GAP_MIXED));
    add_params(1, 0);
    feed(make_spec(SAMPLES_PER_BEAT * 2 * CORE_ROWS, 1'b1, 1'b1, KIND_RANDOM, GAP_MIXED));
    feed(make_spec(SAMPLES_PER_BEAT * 2 * CORE_ROWS, 1'b1, 1'b0, KIND_RANDOM, GAP_MIXED));
    drain();
    add_params(0, 0);
    add_params(1, 1);
    drain();
  endtask

  // Full sectors with two engines, so the pre rows of this engine's next
  // window never wait on its own close. Windows that are first or last in
  // their sector, and the first two of each sector, are left out of the
  // figure.
  task automatic test_throughput();
    int saved_engines;
    int saved_index;
    int first_id;
    int last_id;
    int sector;
    int position;
    int previous;
    longint cycles;
    int intervals;
    real figure;
    saved_engines = engines;
    saved_index = engine_index;
    select_engine(2, 1);
    read_mode = READ_FAST;
    first_id = window_count;
    for (int k = 0; k < 3; k++) begin
      feed(make_spec(N_BITS, 1'b1, 1'b0, KIND_RANDOM, GAP_BURST));
    end
    last_id = window_count;
    drain();

    // Steady-state windows of each sector
    cycles = 0;
    intervals = 0;
    sector = -1;
    position = 0;
    previous = -1;
    for (int id = first_id; id < last_id; id++) begin
      if (windows[id].phantom) continue;
      if (windows[id].sector != sector) begin
        sector = windows[id].sector;
        position = 0;
        previous = -1;
      end
      position++;
      if (windows[id].first || windows[id].last || position <= 2) continue;
      if (previous >= 0) begin
        cycles += windows[id].ready_cycle - windows[previous].ready_cycle;
        intervals++;
      end
      previous = id;
    end
    if (intervals == 0) test_fail("throughput: no steady-state windows");
    figure = real'(cycles) / intervals;
    $display("throughput cfg %s: %0d windows apart, %.1f cycles a window, limit %0d", cfg_name,
             intervals, figure, W + A);
    if (cycles > longint'(intervals) * (W + A)) begin
      report("TARGET", $sformatf("%.1f cycles a window over %0d windows, above W + A = %0d", figure,
                                 intervals, W + A));
    end
    select_engine(saved_engines, saved_index);
  endtask

  task automatic test_reset();
    int wait_cycles;
    read_mode = READ_RANDOM;
    feed(make_spec(SAMPLES_PER_BEAT * 6 * CORE_ROWS, 1'b1, below(2), KIND_RANDOM, GAP_MIXED));
    wait_cycles = 200 + below(3 * (W + A));
    repeat (wait_cycles) @(posedge clk);

    // Reset in mid-traffic, then a sector whose first write is in the
    // first cycle out of reset
    @(negedge clk);
    rst_n = 1'b0;
    running = 1'b0;
    clear_state();
    repeat (RESET_CYCLES) @(negedge clk);
    plan_sector(make_spec(SAMPLES_PER_BEAT * 2 * CORE_ROWS, 1'b1, below(2), KIND_RANDOM,
                          GAP_RANDOM));
    items[0].gap = 0;
    running = 1'b1;
    progress_cycle = cycle;
    @(negedge clk);
    rst_n = 1'b1;
    cover_count[COVER_RESET]++;
    drain();
  endtask

  function automatic void require_covers(input cover_t list[$]);
    foreach (list[k]) begin
      if (cover_count[list[k]] == 0) begin
        report("COVER", $sformatf("%s never seen", list[k].name()));
      end
    end
  endfunction

  task automatic run_test(input string name);
    current_test = name;
    $display("test %s at cycle %0d", name, cycle);
    case (name)
      "random": begin
        test_random();
        require_covers('{COVER_FIRST, COVER_BANK0, COVER_BANK1, COVER_SLOT_WAIT});
      end
      "short": begin
        test_short();
        require_covers('{COVER_ONE_BEAT, COVER_SHORTER_THAN_A, COVER_POST_CUT, COVER_FIRST_LAST,
                         COVER_NO_TLAST, COVER_OPEN_CLOSE_ONE_CYCLE});
      end
      "first": begin
        test_first();
        require_covers('{COVER_FIRST, COVER_FIRST_LAST});
      end
      "saturated": begin
        test_samples(KIND_ASPERITY);
        require_covers('{COVER_SATURATED});
      end
      "dropout": begin
        test_samples(KIND_DROPOUT);
        require_covers('{COVER_DROPOUT});
      end
      "slow_reader": begin
        test_slow_reader();
        require_covers('{COVER_OUTPUT_FULL});
      end
      "banks": begin
        test_banks();
        require_covers('{COVER_PARAM_SWAP, COVER_BANK0, COVER_BANK1});
      end
      "throughput": test_throughput();
      "reset": begin
        test_reset();
        require_covers('{COVER_RESET});
      end
      default: test_fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // A build for another configuration must not pass by accident
  function automatic void check_size(input string name, input int built);
    int asked;
    if ($value$plusargs({name, "=%d"}, asked) && asked != built) begin
      test_fail($sformatf("built with %s %0d, run asked for %0d", name, built, asked));
    end
  endfunction

  initial begin
    int status;
    int word;
    cover_t cover_class;
    string names[$];

    running = 1'b0;
    errors = 0;
    alpha_checked = 0;
    beta_checked = 0;
    cycle = 0;
    progress_cycle = 0;
    window_count = 0;
    sector_count = 0;
    next_buffer = 0;
    x_reported = 1'b0;
    read_mode = READ_RANDOM;
    foreach (cover_count[k]) cover_count[k] = 0;
    clear_state();
    rst_n = 1'b1;
    out_engine_rd_en = 1'b0;
    out_engine_rd_done = 1'b0;
    out_engine_rd_slot = 1'b0;
    out_engine_rd_beat = '0;
    in_engine_wr_en = 1'b0;
    in_engine_open = 1'b0;
    in_engine_close = 1'b0;

    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("OPEN_JOIN=%d", open_join_percent)) open_join_percent = 50;
    if (!$value$plusargs("SECTORS=%d", sectors)) sectors = DEFAULT_SECTORS;
    if (!$value$plusargs("ENGINES=%d", engines)) engines = 1;
    if (!$value$plusargs("ENGINE_INDEX=%d", engine_index)) engine_index = seed % engines;
    stimulus_state = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) << 20);
    junk_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    cfg_name = $sformatf("S%0d_W%0d_A%0d", SAMPLE_W, W, A);
    current_test = test_name;
    $display("unit brd_det_engine cfg %s seed %0d test %s engines %0d index %0d", cfg_name, seed,
             test_name, engines, engine_index);
    check_size("SAMPLE_W", SAMPLE_W);
    check_size("W", W);
    check_size("A", A);
    if (engines < 1 || engine_index < 0 || engine_index >= engines) test_fail("bad engine choice");

    // Three trained sets; set 1 has all predictor sets alike and its own gain
    status = brd_det_dpi_config(SAMPLE_W, W, A, MODEL_ENGINES, N_BITS, BM_SHIFT, BM_MAX, PM_W);
    if (status != 0) test_fail($sformatf("model refused the configuration (%0d)", status));
    if (brd_det_dpi_train(0, seed, 1400, 0) != 0) test_fail("model training of set 0 failed");
    if (brd_det_dpi_train(1, seed + 101, 1100, 1) != 0) test_fail("model training of set 1 failed");
    if (brd_det_dpi_train(2, seed + 202, 1700, 0) != 0) test_fail("model training of set 2 failed");
    word = brd_det_dpi_param_read(1, REG_GAIN);
    if (word == brd_det_dpi_param_read(0, REG_GAIN)) begin
      word = {word[31:8], 8'(word[7:0] * 3 / 4 + 1)};
      brd_det_dpi_param_word(1, REG_GAIN, word);
    end
    for (int set = 0; set < 3; set++) set_params[set] = read_set(set);
    if (set_params[0] == set_params[1]) test_fail("the two banks' parameter sets are the same");
    bank_set[0] = 0;
    bank_set[1] = 1;
    regs_engine_params[0] = set_params[0];
    regs_engine_params[1] = set_params[1];

    // Reset, asserted at time 1 so that a falling edge reaches every flop
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge clk);
    progress_cycle = cycle;
    running = 1'b1;

    if (test_name == "all") begin
      names = '{"short", "first", "random", "saturated", "dropout", "slow_reader", "banks",
                "throughput", "reset", "random"};
    end else begin
      names.push_back(test_name);
    end
    foreach (names[k]) run_test(names[k]);
    current_test = test_name;

    if (test_name == "all") begin
      for (int k = 0; k < NUM_COVERS; k++) begin
        cover_class = cover_t'(k);
        if (cover_count[k] == 0) report("COVER", $sformatf("%s never seen", cover_class.name()));
      end
    end
    for (int k = 0; k < NUM_COVERS; k++) begin
      cover_class = cover_t'(k);
      $display("cover %s %0d", cover_class.name(), cover_count[k]);
    end
    if (errors != 0) test_fail($sformatf("%0d errors", errors));
    $display("unit brd_det_engine cfg %s seed %0d: %0d sectors, %0d windows, %0d cycles", cfg_name,
             seed, sector_count, window_count, cycle);
    $display("metrics compared at %0d alpha writes and %0d beta hand-overs", alpha_checked,
             beta_checked);
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
