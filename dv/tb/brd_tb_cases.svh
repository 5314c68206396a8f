// Corner cases of termination, retry and registers, included in brd_tb

// A sector that is no codeword runs to the iteration limit, then a clean
// sector and a decoded one must come out right
task automatic test_no_converge();
  setting_t setting;
  int pairs;
  pairs = sectors_or(SMALL_CODE ? 3 : 1);
  setting = setting_with(DEFAULT_OFFSET, SMALL_CODE ? 31 : DEFAULT_LIMIT, 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT);
  start_run(0, 10);
  program_setting(setting);
  repeat (pairs) begin
    send(make_sector("noise", BRD_SECTOR_RANDOM, 0.0, setting, WANT_FAILED));
    send(clean_sector(setting));
  end
  send(converging_sector(setting));
  finish_test();
endtask

// True when two decodes of one sector differ anywhere at the output
function automatic bit outputs_differ(input brd_tb_sector first, input brd_tb_sector second);
  if (first.status !== second.status) return 1'b1;
  foreach (first.data[m]) if (first.data[m] !== second.data[m]) return 1'b1;
  return 1'b0;
endfunction

// Near the waterfall the fill offset decides many retries, so sectors whose
// output depends on the retry offset are common there
localparam real EBN0_RETRY_OFFSET = 4.2;

// Retried sectors whose output depends on the retry offset: the model gives
// a different result when the retry uses the first attempt's offset, so a
// block that kept the old offset fails the test
function automatic brd_tb_sector retry_offset_sector(input setting_t setting, input want_t want);
  brd_tb_sector sector;
  brd_tb_sector same;
  for (int attempt = 0; attempt < BUILD_TRIES; attempt++) begin
    sector = make_sector("awgn_retry_offset", BRD_SECTOR_AWGN, EBN0_RETRY_OFFSET, setting, want);
    same = new();
    same.setting = setting;
    same.setting.retry_offset = setting.offset;
    same.beats_sent = sector.beats_sent;
    same.length_error = sector.length_error;
    same.tag = sector.tag;
    if (model_expect(same, MODEL_SLOT) < 0) test_fail_now("model failed to decode a retry sector");
    if (outputs_differ(sector, same)) return sector;
  end
  test_fail_now("no retry sector whose output depends on the retry offset");
  return null;
endfunction

task automatic test_retry_offset();
  setting_t setting;
  int pairs;
  pairs   = sectors_or(SMALL_CODE ? 3 : 1);
  setting = setting_with(DEFAULT_OFFSET, 1, 1, 12, 6);
  start_run(10, 10);
  program_setting(setting);
  repeat (pairs) begin
    send(retry_offset_sector(setting, WANT_RETRY_CONVERGED));
    send(retry_offset_sector(setting, WANT_RETRY));
  end
  finish_test();
endtask

// Register writes while sectors decode. Each sector is built first and
// decoded by the model only when the block takes it up, with the register
// values the testbench holds at that moment. Writes are made only inside an
// attempt, between its start and its stop, where no sector can be taken up,
// so the values each sector samples are known exactly.
localparam int REG_SLOTS = 12;

setting_t reg_shadow;
int reg_sensitive;
brd_tb_sector reg_takeup_queue[$];

// Offsets far above the message values all act alike, so most are small
function automatic int small_offset();
  return int'(test_rng.percent(80) ? test_rng.below(4) : test_rng.below(MSG_MAX + 1));
endfunction

// Low limits hide the offset, so small codes start at two iterations
function automatic int reg_limit();
  return SMALL_CODE ? 2 + int'(test_rng.below(9)) : 1 + int'(test_rng.below(4));
endfunction

function automatic int reg_retry_limit();
  return 1 + int'(test_rng.below(SMALL_CODE ? 8 : 3));
endfunction

function automatic setting_t legal_setting_after(input setting_t setting, input int choice);
  setting_t next;
  next = setting;
  case (choice)
    0: next.offset = small_offset();
    1: next.limit = reg_limit();
    2: next.retry_enable = int'(test_rng.percent(30));
    3: next.retry_offset = small_offset();
    default: next.retry_limit = reg_retry_limit();
  endcase
  return next;
endfunction

// One write of a random register, or now and then an illegal value that
// must be refused and change nothing
task automatic reg_random_write();
  setting_t next;
  int choice;
  logic [31:0] ctrl;
  choice = int'(test_rng.below(5));
  if (test_rng.percent(10)) begin
    case (choice)
      0: expect_write(REG_OFFSET, 1 << W_M, 1'b1, "OFFSET above W_M bits while decoding");
      1: expect_write(REG_LIMIT, 0, 1'b1, "LIMIT 0 while decoding");
      2: expect_write(REG_CTRL, 32'h8, 1'b1, "CTRL bit 3 while decoding");
      3: expect_write(REG_RETRY_OFFSET, 32'h100, 1'b1, "RETRY_OFFSET bit 8 while decoding");
      default: expect_write(REG_RETRY_LIMIT, 32, 1'b1, "RETRY_LIMIT 32 while decoding");
    endcase
    return;
  end
  next = legal_setting_after(reg_shadow, choice);
  ctrl = '0;
  ctrl[CTRL_RETRY_EN_BIT] = next.retry_enable != 0;
  case (choice)
    0: expect_write(REG_OFFSET, next.offset, 1'b0, "OFFSET while decoding");
    1: expect_write(REG_LIMIT, next.limit, 1'b0, "LIMIT while decoding");
    2: expect_write(REG_CTRL, ctrl, 1'b0, "CTRL while decoding");
    3: expect_write(REG_RETRY_OFFSET, next.retry_offset, 1'b0, "RETRY_OFFSET while decoding");
    default: expect_write(REG_RETRY_LIMIT, next.retry_limit, 1'b0, "RETRY_LIMIT while decoding");
  endcase
  reg_shadow = next;
endtask

// Follows the attempt starts in order. A start that is not a retry takes up
// the next sector, which the model then decodes with the held values.
task automatic reg_follow_attempts(input int sectors);
  brd_tb_sector sector;
  brd_tb_sector stale;
  setting_t previous;
  longint start_cycle;
  int taken;
  int stops_before;
  bit retry_next;
  logic [31:0] rdata;
  logic error;
  taken = 0;
  retry_next = 1'b0;
  previous = reg_shadow;
  reg_sensitive = 0;
  while (taken < sectors || retry_next) begin
    while (start_cycles.size() == 0) @(posedge clk);
    start_cycle  = start_cycles.pop_front();
    stops_before = stop_count;
    if (retry_next) begin
      retry_next = 1'b0;
    end else begin
      if (reg_takeup_queue.size() == 0) test_fail("attempt started with no sector loaded");
      sector = reg_takeup_queue.pop_front();
      sector.setting = reg_shadow;
      if (model_expect(sector, 1 + sector.index % REG_SLOTS) < 0)
        test_fail("model failed to decode a sector at take-up");
      retry_next = sector.status.retry;
      taken++;

      // Would the values of the sector before have given another output?
      if (sector.setting != previous) begin
        stale = new();
        stale.setting = previous;
        stale.tag = sector.tag;
        if (model_expect(stale, 1 + sector.index % REG_SLOTS) < 0)
          test_fail("model failed to decode a sector at take-up");
        if (outputs_differ(sector, stale)) reg_sensitive++;
      end
      previous = sector.setting;
      $display("%s taken up in cycle %0d: offset %0d limit %0d retry %0d offset %0d limit %0d",
               sector.describe(), start_cycle, sector.setting.offset, sector.setting.limit,
               sector.setting.retry_enable, sector.setting.retry_offset,
               sector.setting.retry_limit);
    end

    // Writes early in the attempt, and a STATUS read that must show it
    if (test_rng.percent(80)) begin
      repeat (1 + test_rng.below(6)) @(posedge clk);
      repeat (1 + test_rng.below(4)) reg_random_write();
      apb_read(REG_STATUS, rdata, error);
      if (error !== 1'b0 || rdata[0] !== 1'b1)
        protocol_error($sformatf("STATUS read 0x%08h pslverr %0d during an attempt", rdata, error));
      if (stop_count != stops_before)
        test_fail("register writes ran past the end of an attempt, so sampling is unknown");
    end
  end
endtask

task automatic test_reg_decode();
  brd_tb_sector sector;
  int sectors;
  int slot;
  sectors = sectors_or(SMALL_CODE ? 10 : 4);
  start_run(0, 20);
  reg_shadow.offset = small_offset();
  reg_shadow.limit = reg_limit();
  reg_shadow.retry_enable = int'(test_rng.percent(30));
  reg_shadow.retry_offset = small_offset();
  reg_shadow.retry_limit = reg_retry_limit();
  program_setting(reg_shadow);
  fork
    reg_follow_attempts(sectors);
  join_none

  for (int s = 0; s < sectors; s++) begin
    while (source_queue.size() != 0) @(posedge clk);
    sector = new();
    sector.kind_name = "awgn_decoded";
    sector.kind = BRD_SECTOR_AWGN;
    sector.index = sector_count;
    slot = 1 + sector.index % REG_SLOTS;

    // Any sector the block decodes, whatever registers it samples. Most
    // fail at these limits, and their unsatisfied counts show the offset
    // and the limit they were decoded with. The provisional setting only
    // sizes the watchdog.
    for (int attempt = 0; attempt <= BUILD_TRIES; attempt++) begin
      if (attempt == BUILD_TRIES) test_fail("no decoded sector in the allowed seeds");
      sector.seed = model_seed;
      model_seed++;
      sector.ebn0_db = 3.6 + real'(test_rng.below(7)) / 10.0;
      sector.tag = TAG_W'(test_rng.next());
      sector.setting = RESET_SETTING;
      if (model_build(sector, slot) < 0) test_fail("model refused a sector");
      if (model_decode(sector, slot, test_rng) < 0) test_fail("model failed to decode a sector");
      if (sector.status.iterations != 0) break;
    end
    sector.setting = setting_with(0, 31, 1, 0, 31);
    reg_takeup_queue.push_back(sector);
    send(sector);
  end

  // The run must show at least one sector whose output tells the sampled
  // values from those of the sector before
  wait_done();
  $display("%0d of %0d sectors decode differently with the values of the sector before",
           reg_sensitive, sectors);
  if (reg_sensitive == 0) test_fail("no sector showed which register values it sampled");
  finish_test();
endtask

// A failing sector whose tlast is missing, so that every counter moves on
// its status beat
function automatic brd_tb_sector failing_unframed_sector(input setting_t setting);
  brd_tb_sector sector;
  sector = failing_sector(setting);
  sector.tlast_beat = -1;
  sector.length_error = 1'b1;
  sector.kind_name = "awgn_fail_missing_tlast";
  redecode_sector(sector);
  return sector;
endfunction

function automatic logic [11:0] counter_address(input int counter);
  case (counter)
    0: return REG_SECTOR_COUNT;
    1: return REG_FAILURE_COUNT;
    default: return REG_LENGTH_ERROR_COUNT;
  endcase
endfunction

// Waits for a status beat held on the output
task automatic wait_status_offered();
  while (!(m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1)) @(posedge clk);
endtask

// One counter read or clear placed a number of cycles after the cycle in
// which the held status beat is accepted. A counter counts in the cycle
// after the acceptance, so its new value shows from the second cycle, and
// a clear up to and including the cycle of the increment leaves 1.
task automatic counter_event(input bit clear, input int counter, input int delay);
  brd_tb_sector sector;
  int counts_before[3];
  bit moves[3];
  int counts_after[3];
  int want;
  longint acceptance;
  logic [31:0] rdata;
  logic error;
  sector = scoreboard.expected[0];
  counts_before = '{
      scoreboard.sectors_done,
      scoreboard.failures_seen,
      scoreboard.length_errors_seen
  };
  moves = '{1'b1, !sector.status.converged, sector.status.length_error};
  check_counters();

  // The release cycle is the one after this edge, and the beat is taken in
  // the cycle after that
  sink_release_cycle = cycle + 1;
  acceptance = cycle + 2;
  repeat (delay) @(posedge clk);
  if (clear) apb_access(1'b1, REG_CTRL, 32'h1 << CTRL_CLEAR_BIT, 4'hF, rdata, error);
  else apb_access(1'b0, counter_address(counter), '0, 4'h0, rdata, error);
  @(posedge clk);
  if (last_status_cycle != acceptance)
    protocol_error($sformatf(
                   "status beat taken in cycle %0d, not in cycle %0d", last_status_cycle, acceptance
                   ));

  if (!clear) begin
    want = counts_before[counter] + (moves[counter] && delay >= 2 ? 1 : 0);
    $display("counter 0x%03h read %0d cycles after the status beat of cycle %0d: %0d",
             counter_address(counter), delay, acceptance, rdata);
    if (error !== 1'b0 || rdata !== want)
      protocol_error($sformatf(
                     "counter 0x%03h read %0d cycles after the status beat of cycle %0d expected %0d seen 0x%08h pslverr %0d",
                     counter_address(
                         counter
                     ),
                     delay,
                     acceptance,
                     want,
                     rdata,
                     error
                     ));
    return;
  end

  if (error !== 1'b0) protocol_error("CTRL clear refused");
  foreach (counts_after[index]) counts_after[index] = moves[index] && delay <= 1 ? 1 : 0;
  $display(
      "clear %0d cycles after the status beat of cycle %0d, converged %0d: expecting %0d %0d %0d",
      delay, acceptance, sector.status.converged, counts_after[0], counts_after[1],
      counts_after[2]);
  scoreboard.sectors_done = counts_after[0];
  scoreboard.failures_seen = counts_after[1];
  scoreboard.length_errors_seen = counts_after[2];
  check_counters();
endtask

// Counter reads in each of the cycles after a status beat is accepted, and
// counter clears at, with and after the increment of a failed and of a
// converged sector. The first status beat is held until the input is held
// with three sectors in the block.
localparam int COUNTERS = 3;
localparam int READ_DELAYS = 4;
localparam int CLEAR_DELAYS = 3;

task automatic test_counter_timing();
  setting_t setting;
  longint   deadline;
  setting = setting_with(DEFAULT_OFFSET, 1, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  start_run(0, 0);
  program_setting(setting);
  sink_mode = SINK_HOLD_STATUS;
  sink_release_cycle = -1;
  repeat (COUNTERS * READ_DELAYS) send(failing_unframed_sector(setting));
  repeat (CLEAR_DELAYS) begin
    send(failing_unframed_sector(setting));
    send(clean_sector(setting));
  end

  // All three channel buffers taken and the fourth sector held
  wait_status_offered();
  deadline = cycle + 4 * BEATS_IN + 1000;
  while (!(sectors_in_block == 3 && input_position == 0 && s_axis_tvalid === 1'b1 &&
           s_axis_tready === 1'b0)) begin
    if (sectors_in_block == 3 && input_position > 0)
      test_fail("a fourth sector was taken with three sectors in the block");
    if (cycle > deadline) test_fail("input never held with three sectors in the block");
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  if (s_axis_tready !== 1'b0 || input_position != 0)
    protocol_error("input taken with three sectors in the block");

  for (int counter = 0; counter < COUNTERS; counter++) begin
    for (int delay = 0; delay < READ_DELAYS; delay++) begin
      wait_status_offered();
      counter_event(1'b0, counter, delay);
    end
  end
  for (int delay = 0; delay < CLEAR_DELAYS; delay++) begin
    repeat (2) begin
      wait_status_offered();
      counter_event(1'b1, 0, delay);
    end
  end
  sink_mode = SINK_RANDOM;
  finish_test();
endtask

// Register values written ahead of each reset, all away from their reset
// values
function automatic logic [31:0] first_access_value(input int index);
  case (index)
    1: return 32'h1 | (32'h1 << CTRL_CLEAR_BIT);
    2: return 32'd3;
    3: return 32'd9;
    4: return 32'd6;
    5: return 32'd13;
    default: return 32'h5;
  endcase
endfunction

// An access on every register, read and write, in the first cycle after a
// reset taken while the block is idle. Before each reset the registers hold
// other values than their reset values, and before a counter read the
// counters hold 1.
task automatic test_first_access();
  setting_t setting;
  logic [11:0] address;
  logic [31:0] value;
  logic [31:0] want;
  logic [31:0] rdata;
  logic error;
  bit writable;
  setting = setting_with(5, 1, 1, 9, 2);
  start_run(0, 0);
  for (int index = 0; index < REG_COUNT; index++) begin
    address  = 12'(4 * index);
    writable = register_is_writable(address);
    for (int write = 0; write < 2; write++) begin
      program_setting(setting);
      if (write == 0 && address >= REG_SECTOR_COUNT) begin
        send(failing_unframed_sector(setting));
        wait_done();
        check_counters();
      end
      $display("reset, then %s of 0x%03h in the first cycle", write ? "write" : "read", address);
      apply_reset(3);
      value = first_access_value(index);
      apb_access(write != 0, address, value, 4'hF, rdata, error);
      if (write == 0 && (rdata !== register_reset_value(index) || error !== 1'b0))
        protocol_error($sformatf(
                       "first-cycle read of 0x%03h gave 0x%08h pslverr %0d, expected 0x%08h",
                       address,
                       rdata,
                       error,
                       register_reset_value(
                           index
                       )
                       ));
      if (write != 0 && error !== !writable)
        protocol_error($sformatf("first-cycle write of 0x%03h gave pslverr %0d", address, error));

      // Read back, STATUS included, which shows an idle block
      want = register_reset_value(index);
      if (write != 0 && writable) want = value & (address == REG_CTRL ? CTRL_READ_MASK : '1);
      expect_read(address, want, 1'b0, "read after the first-cycle access");
    end
  end

  // An unaligned read, and byte-strobe writes of legal bytes
  expect_read(REG_LIMIT + 12'h2, 32'h0, 1'b1, "unaligned read");
  apb_write_strobe(REG_OFFSET, 32'hFFFF_FF02, 4'b0001, error);
  if (error !== 1'b0) protocol_error("OFFSET low-byte write refused");
  apb_write_strobe(REG_RETRY_LIMIT, 32'h0000_000B, 4'b0011, error);
  if (error !== 1'b0) protocol_error("RETRY_LIMIT two-byte write refused");
  expect_read(REG_OFFSET, 32'h2, 1'b0, "OFFSET after low-byte write");
  expect_read(REG_RETRY_LIMIT, 32'hB, 1'b0, "RETRY_LIMIT after two-byte write");

  // The block still decodes
  program_setting(setting);
  send(clean_sector(setting));
  send(failing_sector(setting));
  finish_test();
endtask

// Outcomes that the other tests reach only by chance: a sector failing at a
// limit of 1 with retry off, and with retry on, sectors converging in one
// iteration and exactly at their limit, which need no retry
localparam real EBN0_ONE_ITERATION = SMALL_CODE ? 4.5 : 5.5;
localparam real EBN0_THREE_ITERATIONS = 4.4;
localparam int OUTCOME_LIMIT = 3;

task automatic test_outcomes();
  setting_t setting;
  start_run(10, 10);
  setting = setting_with(DEFAULT_OFFSET, 1, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  program_setting(setting);
  send(failing_sector(setting));
  wait_done();

  setting = setting_with(DEFAULT_OFFSET, OUTCOME_LIMIT, 1, DEFAULT_RETRY_OFFSET, 2);
  program_setting(setting);
  send(make_sector("awgn_1", BRD_SECTOR_AWGN, EBN0_ONE_ITERATION, setting, WANT_DECODED_CONVERGED, 1
       ));
  send(make_sector(
       "awgn_3",
       BRD_SECTOR_AWGN,
       EBN0_THREE_ITERATIONS,
       setting,
       WANT_DECODED_CONVERGED,
       OUTCOME_LIMIT
       ));
  finish_test();
endtask
