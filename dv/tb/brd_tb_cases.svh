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
