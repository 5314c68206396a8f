// Top-level tests, included in brd_tb

// Channel quality of each sector class, in Eb/N0 dB
localparam real EBN0_CONVERGE = 4.5;
localparam real EBN0_RETRY = 4.5;
localparam real EBN0_FAIL = 2.0;
localparam real EBN0_CLEAN = 12.0;

// The default code costs several thousand cycles a sector, so small
// configurations run more sectors
localparam bit SMALL_CODE = Z <= 64;

localparam int FLIP_SYMBOLS = 8;
// The formal configuration has only 16 symbols, so its burst is shorter
localparam int BURST_LENGTH = 64;
localparam int LOW_RELIABILITY = 4;

function automatic setting_t setting_with(input int offset, input int limit, input int retry_enable,
                                          input int retry_offset, input int retry_limit);
  setting_t setting;
  setting.offset = offset;
  setting.limit = limit;
  setting.retry_enable = retry_enable;
  setting.retry_offset = retry_offset;
  setting.retry_limit = retry_limit;
  return setting;
endfunction

function automatic brd_tb_sector converging_sector(input setting_t setting);
  return make_sector("awgn", BRD_SECTOR_AWGN, EBN0_CONVERGE, setting, WANT_DECODED_CONVERGED);
endfunction

function automatic brd_tb_sector failing_sector(input setting_t setting);
  return make_sector("awgn_fail", BRD_SECTOR_AWGN, EBN0_FAIL, setting, WANT_FAILED);
endfunction

function automatic brd_tb_sector clean_sector(input setting_t setting);
  return make_sector("clean", BRD_SECTOR_AWGN, EBN0_CLEAN, setting, WANT_NOT_DECODED);
endfunction

function automatic brd_tb_sector zero_sector(input setting_t setting);
  return make_sector("zero_sat", BRD_SECTOR_ZERO, EBN0_CLEAN, setting, WANT_NOT_DECODED);
endfunction

// All-zero codeword at saturated reliability with a few symbols turned to a
// wrong hard decision, so that the decoder runs with every other message
// saturated
function automatic brd_tb_sector flipped_zero_sector(input setting_t setting);
  brd_tb_sector sector;
  int rel[15];
  int position;
  int wrong;
  sector = make_sector("zero_sat_flip", BRD_SECTOR_ZERO, EBN0_CLEAN, setting, WANT_ANY);
  for (int flip = 0; flip < FLIP_SYMBOLS; flip++) begin
    position = int'(test_rng.below(N));
    wrong = 1 + int'(test_rng.below(15));
    foreach (rel[eta]) rel[eta] = MSG_MAX;
    // The transmitted zero is deviation wrong from the hard decision
    rel[wrong-1] = LOW_RELIABILITY + int'(test_rng.below(4));
    brd_model_set_symbol(MODEL_SLOT, position, wrong, rel);
  end
  redecode_sector(sector);
  return sector;
endfunction

function automatic brd_tb_sector burst_sector(input setting_t setting);
  brd_tb_sector sector;
  sector = new();
  sector.kind_name = "burst";
  sector.kind = BRD_SECTOR_BURST;
  sector.ebn0_db = EBN0_CONVERGE + 1.0;
  sector.setting = setting;
  sector.seed = model_seed;
  model_seed++;
  sector.tag = TAG_W'(test_rng.next());
  sector.burst_length = N > 2 * BURST_LENGTH ? BURST_LENGTH : N / 4;
  sector.burst_start = int'(test_rng.below(N - sector.burst_length));
  if (model_build(sector, MODEL_SLOT) < 0) test_fail_now("model refused a burst sector");
  redecode_sector(sector);
  return sector;
endfunction

// Fisher-Yates on the test generator, so the order is the same in every
// simulator
function automatic void shuffle(ref brd_tb_sector sectors[$]);
  brd_tb_sector swap;
  int other;
  for (int i = sectors.size() - 1; i > 0; i--) begin
    other = int'(test_rng.below(i + 1));
    swap = sectors[i];
    sectors[i] = sectors[other];
    sectors[other] = swap;
  end
endfunction

function automatic void test_fail_now(input string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1, "TEST FAILED");
endfunction

// Several noisy codewords that converge, back to back
task automatic test_converge();
  setting_t setting;
  setting = RESET_SETTING;
  start_run(0, 25);
  program_setting(setting);
  repeat (sectors_or(SMALL_CODE ? 8 : 2)) send(converging_sector(setting));
  finish_test();
endtask

// All-zero codeword at saturated reliability, clean and with a few weak
// wrong symbols
task automatic test_allzero_sat();
  setting_t setting;
  setting = RESET_SETTING;
  start_run(0, 10);
  program_setting(setting);
  send(zero_sector(setting));
  repeat (sectors_or(SMALL_CODE ? 4 : 1)) send(flipped_zero_sector(setting));
  send(zero_sector(setting));
  finish_test();
endtask

// Noisy sectors that fail at a limit of 1 or 2
task automatic test_fail_limit();
  setting_t setting;
  setting = setting_with(DEFAULT_OFFSET, 1 + int'(test_rng.below(2)), 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT);
  start_run(20, 0);
  program_setting(setting);
  $display("iteration limit %0d", setting.limit);
  repeat (sectors_or(SMALL_CODE ? 6 : 2)) send(failing_sector(setting));
  finish_test();
endtask

// Noiseless codewords, reported with zero iterations
task automatic test_zero_syndrome();
  setting_t setting;
  setting = RESET_SETTING;
  start_run(10, 50);
  program_setting(setting);
  repeat (sectors_or(SMALL_CODE ? 8 : 3)) send(clean_sector(setting));
  finish_test();
endtask

// A few of each class in two register phases
task automatic test_mixed();
  setting_t setting;
  brd_tb_sector sectors[$];
  start_run(20, 30);

  // Phase one at a low limit
  setting = setting_with(DEFAULT_OFFSET, 4, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  program_setting(setting);
  sectors.push_back(converging_sector(setting));
  sectors.push_back(failing_sector(setting));
  sectors.push_back(clean_sector(setting));
  sectors.push_back(flipped_zero_sector(setting));
  if (SMALL_CODE) begin
    sectors.push_back(converging_sector(setting));
    sectors.push_back(zero_sector(setting));
    sectors.push_back(failing_sector(setting));
  end
  shuffle(sectors);
  foreach (sectors[i]) send(sectors[i]);
  wait_done();
  sectors.delete();

  // Phase two with another offset and limit
  setting = setting_with(3, 6, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  program_setting(setting);
  sectors.push_back(failing_sector(setting));
  sectors.push_back(clean_sector(setting));
  sectors.push_back(converging_sector(setting));
  if (SMALL_CODE) begin
    sectors.push_back(zero_sector(setting));
    sectors.push_back(converging_sector(setting));
  end
  foreach (sectors[i]) send(sectors[i]);
  finish_test();
endtask

// Retry after a failed first attempt, with its own offset and limit
task automatic test_retry();
  setting_t setting;
  setting = setting_with(DEFAULT_OFFSET, 1, 1, 4, SMALL_CODE ? 10 : 6);
  start_run(10, 10);
  program_setting(setting);
  repeat (sectors_or(
      SMALL_CODE ? 4 : 1
  )) begin
    send(make_sector("awgn_retry", BRD_SECTOR_AWGN, EBN0_RETRY, setting, WANT_RETRY_CONVERGED));
  end
  send(failing_sector(setting));
  send(clean_sector(setting));
  finish_test();
endtask

// Erasure burst of 64 symbols, equal reliabilities at the truncation
// boundary, and a never-converging sector followed by a clean one
task automatic test_corners();
  setting_t setting;
  setting = setting_with(DEFAULT_OFFSET, SMALL_CODE ? 12 : 5, 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT);
  start_run(10, 20);
  program_setting(setting);
  send(burst_sector(setting));
  send(make_sector("tie", BRD_SECTOR_TIE, EBN0_CONVERGE, setting, WANT_ANY));
  send(failing_sector(setting));
  send(clean_sector(setting));
  finish_test();
endtask

// Early tlast and missing tlast, each followed by a good sector
task automatic test_framing();
  setting_t setting;
  brd_tb_sector sector;
  setting = setting_with(DEFAULT_OFFSET, 3, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  start_run(10, 10);
  program_setting(setting);

  sector = clean_sector(setting);
  sector.beats_sent = 1 + int'(test_rng.below(BEATS_IN - 1));
  sector.tlast_beat = sector.beats_sent - 1;
  sector.length_error = 1'b1;
  sector.kind_name = "early_tlast";
  redecode_sector(sector);
  send(sector);
  send(clean_sector(setting));

  sector = clean_sector(setting);
  sector.tlast_beat = -1;
  sector.length_error = 1'b1;
  sector.kind_name = "missing_tlast";
  redecode_sector(sector);
  send(sector);
  send(converging_sector(setting));

  // A one-beat sector
  sector = clean_sector(setting);
  sector.beats_sent = 1;
  sector.tlast_beat = 0;
  sector.length_error = 1'b1;
  sector.kind_name = "one_beat";
  redecode_sector(sector);
  send(sector);
  send(clean_sector(setting));
  finish_test();
endtask

// Resets under traffic: one sector decoding with the next half loaded, a
// status beat held by back-pressure, a sector halfway through its data
// beats, and a first sector half loaded. After each the three ports are used
// in the first cycle out of reset, and clean and decoded sectors must come
// out right.
task automatic test_reset_mid();
  setting_t setting;
  int beats_before;
  setting = setting_with(DEFAULT_OFFSET, SMALL_CODE ? 20 : 6, 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT);
  start_run(0, 10);

  // Decoding, next sector half loaded
  program_setting(setting);
  beats_before = beats_accepted;
  send(failing_sector(setting));
  send(converging_sector(setting));
  while (beats_accepted < beats_before + BEATS_IN + BEATS_IN / 2) @(posedge clk);
  reset_and_recover(setting);

  // Status beat waiting on the output
  sink_mode = SINK_HOLD_STATUS;
  send(clean_sector(setting));
  while (!(m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1)) @(posedge clk);
  repeat (5) @(posedge clk);
  sink_mode = SINK_RANDOM;
  reset_and_recover(setting);

  // Halfway through the data beats
  send(converging_sector(setting));
  while (scoreboard.beat_index < BEATS_OUT / 2) @(posedge clk);
  reset_and_recover(setting);

  // First sector half loaded
  beats_before = beats_accepted;
  send(converging_sector(setting));
  while (beats_accepted < beats_before + BEATS_IN / 2) @(posedge clk);
  reset_and_recover(setting);
  finish_test();
endtask

// Checks the first cycle out of reset: an input beat is taken, the output
// is ready with nothing to send, and the APB setup phase is on the bus
task automatic check_first_cycle();
  @(posedge clk);
  if (!(s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1))
    protocol_error("no input beat taken in the first cycle after reset");
  if (m_axis_tready !== 1'b1 || m_axis_tvalid !== 1'b0)
    protocol_error(
        $sformatf(
        "output ready %b valid %b in the first cycle after reset", m_axis_tready, m_axis_tvalid));
  if (!(apb_psel === 1'b1 && apb_penable === 1'b0))
    protocol_error("no APB setup phase in the first cycle after reset");
endtask

// A clean sector is offered from the first cycle. Its status does not
// depend on the registers, so it may be taken up before or after the
// reprogramming below.
task automatic reset_and_recover(input setting_t setting);
  logic [31:0] rdata;
  logic error;
  $display("reset at cycle %0d with %0d beats accepted", cycle, beats_accepted);
  sink_mode = SINK_READY;
  apply_reset(3, clean_sector(RESET_SETTING));
  fork
    check_first_cycle();
  join_none
  apb_access(1'b0, REG_ID, '0, 4'h0, rdata, error);
  if (rdata !== ID_VALUE || error !== 1'b0)
    protocol_error($sformatf(
                   "ID read in the first cycle after reset gave 0x%08h pslverr %0d", rdata, error));
  sink_mode = SINK_RANDOM;
  expect_read(REG_OFFSET, DEFAULT_OFFSET, 1'b0, "OFFSET after reset");
  expect_read(REG_LIMIT, DEFAULT_LIMIT, 1'b0, "LIMIT after reset");
  expect_read(REG_CTRL, 32'h0, 1'b0, "CTRL after reset");
  check_counters();

  // Anything left of the aborted sectors would meet the scoreboard ahead
  // of the clean sector's beats
  program_setting(setting);
  send(clean_sector(setting));
  send(converging_sector(setting));
  wait_done();
  check_counters();
endtask

// Register writes while a sector decodes: the first sector keeps the values
// it started with and the next one takes the new ones
task automatic test_reg_update();
  setting_t old_setting;
  setting_t new_setting;
  brd_tb_sector first;
  brd_tb_sector second;
  old_setting = setting_with(DEFAULT_OFFSET, 2, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  new_setting = setting_with(5, 3, 0, DEFAULT_RETRY_OFFSET, DEFAULT_RETRY_LIMIT);
  start_run(0, 0);
  program_setting(old_setting);
  first  = failing_sector(old_setting);
  second = failing_sector(new_setting);
  send(first);
  send(second);
  while (beats_accepted < BEATS_IN + BEATS_IN / 2) @(posedge clk);
  program_setting(new_setting);
  if (beats_accepted >= 2 * BEATS_IN) protocol_error("registers written after the second load");
  finish_test();
endtask

// Register map, reset values, refused accesses, byte strobes and the
// counters, including a clear in the cycle a status beat is accepted
task automatic test_regs();
  logic [31:0] rdata;
  logic error;
  longint release_cycle;
  setting_t setting;
  start_run(0, 0);

  // First access in the first cycle out of reset
  apb_access(1'b0, REG_ID, '0, 4'h0, rdata, error);
  if (rdata !== ID_VALUE || error !== 1'b0)
    protocol_error($sformatf("first ID read gave 0x%08h pslverr %0d", rdata, error));

  // Reset values
  expect_read(REG_CTRL, 32'h0, 1'b0, "CTRL reset");
  expect_read(REG_OFFSET, DEFAULT_OFFSET, 1'b0, "OFFSET reset");
  expect_read(REG_LIMIT, DEFAULT_LIMIT, 1'b0, "LIMIT reset");
  expect_read(REG_RETRY_OFFSET, DEFAULT_RETRY_OFFSET, 1'b0, "RETRY_OFFSET reset");
  expect_read(REG_RETRY_LIMIT, DEFAULT_RETRY_LIMIT, 1'b0, "RETRY_LIMIT reset");
  expect_read(REG_STATUS, 32'h0, 1'b0, "STATUS idle");
  check_counters();

  // Unmapped addresses
  expect_read(12'h028, 32'h0, 1'b1, "unmapped read");
  expect_read(12'hFFC, 32'h0, 1'b1, "unmapped read");
  expect_write(12'h028, 32'h1, 1'b1, "unmapped write");

  // Read-only registers refuse writes and keep their value
  expect_write(REG_ID, 32'h0, 1'b1, "ID write");
  expect_read(REG_ID, ID_VALUE, 1'b0, "ID after write");
  expect_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1, "STATUS write");
  expect_write(REG_SECTOR_COUNT, 32'h5, 1'b1, "SECTOR_COUNT write");
  expect_write(REG_FAILURE_COUNT, 32'h5, 1'b1, "FAILURE_COUNT write");
  expect_write(REG_LENGTH_ERROR_COUNT, 32'h5, 1'b1, "LENGTH_ERROR_COUNT write");
  check_counters();

  // Legal extremes
  expect_write(REG_LIMIT, 1, 1'b0, "LIMIT 1");
  expect_read(REG_LIMIT, 1, 1'b0, "LIMIT 1");
  expect_write(REG_LIMIT, 31, 1'b0, "LIMIT 31");
  expect_read(REG_LIMIT, 31, 1'b0, "LIMIT 31");
  expect_write(REG_OFFSET, MSG_MAX, 1'b0, "OFFSET max");
  expect_read(REG_OFFSET, MSG_MAX, 1'b0, "OFFSET max");
  expect_write(REG_OFFSET, 0, 1'b0, "OFFSET 0");
  expect_read(REG_OFFSET, 0, 1'b0, "OFFSET 0");
  expect_write(REG_RETRY_LIMIT, 31, 1'b0, "RETRY_LIMIT 31");
  expect_read(REG_RETRY_LIMIT, 31, 1'b0, "RETRY_LIMIT 31");

  // Illegal values are refused and change nothing
  expect_write(REG_LIMIT, 0, 1'b1, "LIMIT 0");
  expect_read(REG_LIMIT, 31, 1'b0, "LIMIT after refused write");
  expect_write(REG_RETRY_LIMIT, 0, 1'b1, "RETRY_LIMIT 0");
  expect_read(REG_RETRY_LIMIT, 31, 1'b0, "RETRY_LIMIT after refused write");
  expect_write(REG_OFFSET, 1 << W_M, 1'b1, "OFFSET above W_M bits");
  expect_read(REG_OFFSET, 0, 1'b0, "OFFSET after refused write");
  expect_write(REG_RETRY_OFFSET, 32'h8000_0000, 1'b1, "RETRY_OFFSET bit 31");
  expect_read(REG_RETRY_OFFSET, DEFAULT_RETRY_OFFSET, 1'b0, "RETRY_OFFSET after refused write");
  expect_write(REG_CTRL, 32'h4, 1'b1, "CTRL bit 2");
  expect_read(REG_CTRL, 32'h0, 1'b0, "CTRL after refused write");

  // Byte strobes merge with the held value before the check
  apb_write_strobe(REG_LIMIT, 32'hFFFF_FF07, 4'b0001, error);
  if (error !== 1'b0) protocol_error("LIMIT low-byte write refused");
  expect_read(REG_LIMIT, 7, 1'b0, "LIMIT after low-byte write");
  apb_write_strobe(REG_OFFSET, 32'h0000_0100, 4'b0010, error);
  if (error !== 1'b1) protocol_error("OFFSET byte-1 write of an illegal word accepted");
  expect_read(REG_OFFSET, 0, 1'b0, "OFFSET after refused strobe write");
  apb_write_strobe(REG_LIMIT, 32'h0000_0000, 4'b0000, error);
  if (error !== 1'b0) protocol_error("LIMIT write without strobes refused");
  expect_read(REG_LIMIT, 7, 1'b0, "LIMIT after write without strobes");

  // CTRL fields
  expect_write(REG_CTRL, 32'h1, 1'b0, "CTRL retry enable");
  expect_read(REG_CTRL, 32'h1, 1'b0, "CTRL retry enable");
  expect_write(REG_CTRL, 32'h0, 1'b0, "CTRL clear retry enable");

  // Counters after traffic, then a clear
  setting = RESET_SETTING;
  program_setting(setting);
  send(clean_sector(setting));
  send(clean_sector(setting));
  wait_done();
  check_counters();
  expect_write(REG_CTRL, 32'h2, 1'b0, "CTRL clear");
  expect_read(REG_CTRL, 32'h0, 1'b0, "CTRL clear reads 0");
  scoreboard.clear_counts();
  check_counters();

  // Clear in the cycle the next status beat is accepted: the count is 1
  sink_mode = SINK_HOLD_STATUS;
  send(clean_sector(setting));
  while (!(m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1)) @(posedge clk);
  repeat (3) @(posedge clk);
  release_cycle = cycle + 1;
  sink_release_cycle = release_cycle;
  apb_access(1'b1, REG_CTRL, 32'h2, 4'hF, rdata, error);
  if (error !== 1'b0) protocol_error("CTRL clear refused");
  sink_mode = SINK_RANDOM;
  @(posedge clk);
  if (last_status_cycle != release_cycle + 1)
    protocol_error($sformatf(
                   "status beat taken in cycle %0d, not with the clear in cycle %0d",
                   last_status_cycle,
                   release_cycle + 1
                   ));
  wait_done();
  expect_read(REG_SECTOR_COUNT, 1, 1'b0, "SECTOR_COUNT after clear at increment");
  expect_read(REG_FAILURE_COUNT, 0, 1'b0, "FAILURE_COUNT after clear at increment");
  expect_read(REG_LENGTH_ERROR_COUNT, 0, 1'b0, "LENGTH_ERROR_COUNT after clear at increment");
  scoreboard.clear_counts();
  scoreboard.sectors_done = 1;
  finish_test();
endtask

// Random register settings and sector classes on a fixed seed. Registers
// change only between phases, once every sector of the phase is out.
function automatic setting_t random_setting();
  setting_t setting;
  int offset_choice;
  offset_choice = int'(test_rng.below(10));
  setting.offset = offset_choice == 0 ? 0 :
      offset_choice == 1 ? MSG_MAX : int'(test_rng.below(MSG_MAX + 1));
  setting.limit = 1 + int'(test_rng.below(SMALL_CODE ? 12 : 5));
  if (SMALL_CODE && test_rng.percent(10)) setting.limit = 31;
  setting.retry_enable = int'(test_rng.percent(40));
  setting.retry_offset = int'(test_rng.below(MSG_MAX + 1));
  setting.retry_limit  = 1 + int'(test_rng.below(SMALL_CODE ? 10 : 4));
  return setting;
endfunction

function automatic brd_tb_sector random_sector(input setting_t setting);
  brd_tb_sector sector;
  real ebn0_db;
  int framing;
  ebn0_db = 3.5 + real'(test_rng.below(26)) / 10.0;
  case (test_rng.below(
      8
  ))
    0: sector = clean_sector(setting);
    1: sector = zero_sector(setting);
    2: sector = flipped_zero_sector(setting);
    3: sector = make_sector("noise", BRD_SECTOR_RANDOM, 0.0, setting, WANT_ANY);
    4: sector = burst_sector(setting);
    5: sector = make_sector("tie", BRD_SECTOR_TIE, ebn0_db, setting, WANT_ANY);
    default: sector = make_sector("awgn_any", BRD_SECTOR_AWGN, ebn0_db, setting, WANT_ANY);
  endcase

  // Framing errors on one sector in ten. The sector is still in the model
  // slot, so only the framing changes before the second decode.
  framing = int'(test_rng.below(20));
  if (framing == 0) begin
    sector.beats_sent = 1 + int'(test_rng.below(BEATS_IN - 1));
    sector.tlast_beat = sector.beats_sent - 1;
    sector.length_error = 1'b1;
    sector.kind_name = {sector.kind_name, "_early_tlast"};
    redecode_sector(sector);
  end else if (framing == 1) begin
    sector.tlast_beat = -1;
    sector.length_error = 1'b1;
    sector.kind_name = {sector.kind_name, "_missing_tlast"};
    redecode_sector(sector);
  end
  return sector;
endfunction

task automatic test_random();
  setting_t setting;
  int phases;
  int count;
  phases = sectors_or(SMALL_CODE ? 6 : 2);
  start_run(int'(test_rng.below(40)), int'(test_rng.below(60)));
  for (int phase = 0; phase < phases; phase++) begin
    setting = random_setting();
    $display("phase %0d offset %0d limit %0d retry %0d offset %0d limit %0d", phase, setting.offset,
             setting.limit, setting.retry_enable, setting.retry_offset, setting.retry_limit);
    program_setting(setting);
    count = 1 + int'(test_rng.below(SMALL_CODE ? 4 : 2));
    repeat (count) send(random_sector(setting));
    wait_done();
  end
  finish_test();
endtask

task automatic run_test();
  case (test_name)
    "converge": test_converge();
    "allzero_sat": test_allzero_sat();
    "fail_limit": test_fail_limit();
    "zero_syndrome": test_zero_syndrome();
    "mixed": test_mixed();
    "retry": test_retry();
    "corners": test_corners();
    "framing": test_framing();
    "reset_mid": test_reset_mid();
    "reg_update": test_reg_update();
    "regs": test_regs();
    "random": test_random();
    "no_converge": test_no_converge();
    "retry_offset": test_retry_offset();
    "reg_decode": test_reg_decode();
    "counter_timing": test_counter_timing();
    "first_access": test_first_access();
    "outcomes": test_outcomes();
    "perf_fixed": test_perf_fixed();
    "perf_mixed": test_perf_mixed();
    "perf_alternating": test_perf_alternating();
    default: test_fail($sformatf("unknown test %s", test_name));
  endcase
endtask
