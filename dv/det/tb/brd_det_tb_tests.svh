// Tests of the detector testbench, included in brd_det_top_tb

// Channel SNR of the sectors and of the training, in hundredths of a dB
localparam int DEFAULT_SNR = 1600;

// The shipped configuration costs about 5,000 cycles a sector, so the small
// ones run more sectors
localparam bit SMALL = CFG_N_BITS <= 8192;
localparam int PERF_SECTORS_SHORT = 12;
localparam int ALIGN_TRIES = 4;

localparam logic [31:0] CTRL_COMMIT = 32'h1 << CTRL_COMMIT_BIT;
localparam logic [31:0] CTRL_CLEAR = 32'h1 << CTRL_CLEAR_BIT;

function automatic int random_beats_between(input int low, input int high);
  if (high < low) return low;
  return test_rng.range(low, high);
endfunction

// Random framing and two parameter sets, the second committed in mid-traffic
task automatic test_random();
  int count;
  start_run(20, 25);
  program_params(trained_params(seed));
  count = sectors_or(SMALL ? 16 : 3);
  for (int i = 0; i < count; i++) begin
    if (i == count / 2) begin
      wait_not_pending();
      program_commit_now(random_params());
    end
    send(i == 0 ? full_sector() : random_framing_sector());
  end
  finish_test();
endtask

// Writes a set into the shadow and commits it without waiting for the copy
task automatic program_commit_now(input param_words_t words);
  foreach (words[i]) apb_write(param_address(i), words[i]);
  apb_write(REG_CTRL, CTRL_COMMIT);
endtask

// Every way a sector can end
task automatic test_framing();
  start_run(15, 20);
  program_params(trained_params(seed));
  send(full_sector());
  send(short_sector(random_beats_between(WINDOW_BEATS + 1, SECTOR_BEATS - 1)));
  send(missing_sector());
  send(full_sector());
  send(short_sector(1));
  send(short_sector(random_beats_between(2, WINDOW_BEATS - 1)));
  send(short_sector(1));
  send(short_sector(WINDOW_BEATS));
  send(short_sector(2 * WINDOW_BEATS < SECTOR_BEATS ? 2 * WINDOW_BEATS : SECTOR_BEATS - 1));
  send(short_sector(WINDOW_BEATS + 1 < SECTOR_BEATS ? WINDOW_BEATS + 1 : SECTOR_BEATS - 1));
  send(missing_sector());
  send(short_sector(1));
  send(full_sector());
  finish_test();
endtask

// Samples held at the largest value over a quarter of the sector, with
// trained tables and with tables that saturate most branch metrics
task automatic test_saturated();
  start_run(10, 20);
  program_params(trained_params(seed));
  send(make_sector("asperity", CHANNEL_ASPERITY, SECTOR_BEATS, 1'b1));
  send(make_sector("asperity_early", CHANNEL_ASPERITY,
                   random_beats_between(SECTOR_BEATS / 2 + 1, SECTOR_BEATS - 1), 1'b1));
  wait_done();
  program_params(random_params());
  send(make_sector("asperity", CHANNEL_ASPERITY, SECTOR_BEATS, 1'b1));
  finish_test();
endtask

// GAIN and GAIN_SHIFT changed by commit while sectors stream
task automatic test_gain_change();
  param_words_t trained;
  brd_det_tb_sector first;
  brd_det_tb_sector second;
  int gain;
  int shift;
  start_run(10, 20);
  trained = trained_params(seed);
  gain = int'(trained[0][7:0]);
  shift = int'(trained[0][11:8]);
  program_params(trained);
  first = full_sector();
  second = full_sector();
  send(first);
  send(second);
  send(full_sector());
  wait_started(first, SECTOR_BEATS / 2);
  wait_not_pending();
  apb_write(REG_GAIN, {20'h0, 4'(shift), 8'(gain ^ 8'h5A)});
  apb_write(REG_CTRL, CTRL_COMMIT);
  wait_started(second, SECTOR_BEATS / 2);
  wait_not_pending();
  apb_write(REG_GAIN, {20'h0, 4'(shift == 0 ? 1 : shift - 1), 8'(gain + 8'd37)});
  apb_write(REG_CTRL, CTRL_COMMIT);
  send(full_sector());
  finish_test();
  if (first.bank == second.bank) test_fail("the first commit did not reach the second sector");
endtask

// Two commits around a one-beat sector: the second waits until the windows
// of the sector before it have left
task automatic test_commit_one_beat();
  brd_det_tb_sector earlier;
  brd_det_tb_sector single;
  brd_det_tb_sector after;
  brd_det_tb_sector later;
  param_words_t second_set;
  param_words_t third_set;
  start_run(0, 15);
  program_params(trained_params(seed));
  second_set = with_gain(trained_params(seed + 1), 91, 4);
  third_set = with_gain(random_params(), 200, 6);
  earlier = full_sector();
  single = short_sector(1);
  after = full_sector();
  after.hold_beat = 0;
  later = full_sector();
  send(earlier);
  wait_started(earlier, SECTOR_BEATS / 2);
  program_params(second_set);
  foreach (third_set[i]) apb_write(param_address(i), third_set[i]);
  send(single);
  send(after);
  send(later);
  wait_started(single);
  commit_at_first_beat(after, 0);
  finish_test();
endtask

// Commits the shadow so that its access phase falls in the cycle in which
// the held first beat of a sector is offered (lead 0), or one cycle earlier
// it (lead 1), and tells whether the beat was taken in that cycle
task automatic commit_at_first_beat(input brd_det_tb_sector sector, input int lead);
  logic [31:0] unused_rdata;
  logic unused_error;
  @(posedge clk);
  fork
    apb_access(1'b1, REG_CTRL, CTRL_COMMIT, 4'hF, unused_rdata, unused_error);
    begin
      repeat (lead) @(posedge clk);
      release_hold(sector);
    end
  join
  wait_started(sector);
endtask

// A commit in the cycle of a first beat, and a copy in the cycle of a first
// beat
task automatic test_commit_first_beat();
  brd_det_tb_sector sector;
  bit aligned;
  start_run(0, 10);
  program_params(trained_params(seed));
  send(short_sector(random_beats_between(2, 2 * WINDOW_BEATS)));

  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    wait_not_pending();
    apb_write(REG_GAIN, {20'h0, 4'(test_rng.below(6)), 8'(test_rng.next())});
    sector = short_sector(random_beats_between(WINDOW_BEATS, 3 * WINDOW_BEATS));
    sector.hold_beat = 0;
    send(sector);
    commit_at_first_beat(sector, 0);
    aligned = sector.first_cycle == commit_cycle;
    $display("commit in cycle %0d, first beat in cycle %0d", commit_cycle, sector.first_cycle);
  end
  if (!aligned) test_fail("no commit fell in the cycle of a first beat");

  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    wait_not_pending();
    apb_write(REG_GAIN, {20'h0, 4'(test_rng.below(6)), 8'(test_rng.next())});
    sector = short_sector(random_beats_between(WINDOW_BEATS, 3 * WINDOW_BEATS));
    sector.hold_beat = 0;
    send(sector);
    commit_at_first_beat(sector, 1);
    aligned = sector.first_cycle == copy_cycle;
    $display("copy in cycle %0d, first beat in cycle %0d", copy_cycle, sector.first_cycle);
  end
  if (!aligned) test_fail("no copy fell in the cycle of a first beat");
  send(full_sector());
  finish_test();
endtask

// Commits and shadow writes while a commit is pending. The output is held
// from the middle of the first sector, so its windows stay in flight on the
// idle bank until the checks are done. A last commit waits with the input
// stopped and the output ready.
task automatic test_commit_pending();
  brd_det_tb_sector earlier;
  param_words_t second_set;
  param_words_t third_set;
  logic [31:0] status;
  start_run(0, 20);
  program_params(trained_params(seed));
  second_set = with_gain(trained_params(seed + 7), 60, 3);
  third_set = with_gain(trained_params(seed + 9), 150, 5);
  earlier = full_sector();
  send(earlier);
  send(full_sector());
  wait_started(earlier, SECTOR_BEATS / 2);
  watchdog_paused = 1'b1;
  sink_mode = SINK_HOLD;
  program_params(second_set);
  foreach (third_set[i]) apb_write(param_address(i), third_set[i]);
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_read(REG_STATUS, status);
  if (status[0] !== 1'b1) test_fail("the commit did not wait for the windows of the idle bank");
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_write(REG_CTRL, CTRL_COMMIT | CTRL_CLEAR);
  apb_write(REG_GAIN, 32'h0000_0321);
  apb_write(REG_SET_BASE + 12'h8, test_rng.next());
  apb_write(REG_MEAN_BASE + 12'h1C, {16'h0, 16'(test_rng.next())}, 4'h3);
  apb_read(REG_GAIN, status);
  apb_read(REG_SET_BASE + 12'h8, status);
  apb_read(REG_MEAN_BASE + 12'h1C, status);
  apb_write(REG_CTRL, CTRL_CLEAR);
  apb_read(REG_SECTOR_COUNT, status);
  apb_read(REG_STATUS, status);
  sink_mode = SINK_RANDOM;
  watchdog_paused = 1'b0;

  send(full_sector());
  wait_not_pending();
  apb_write(REG_GAIN, {20'h0, 4'd2, 8'd77});
  apb_write(REG_CTRL, CTRL_COMMIT | CTRL_CLEAR);
  send(short_sector(random_beats_between(2, SECTOR_BEATS - 1)));
  wait_done();
  commit_after_input_stops();
  finish_test();
endtask

// A full sector at the input's full rate with the output always ready. A
// commit in its middle copies at once, so its windows stay on the bank that
// is now idle, and a second commit waits for them with the input stopped at
// the sector's end.
task automatic commit_after_input_stops();
  brd_det_tb_sector last;
  idle_pct = 0;
  sink_mode = SINK_READY;
  last = full_sector();
  send(last);
  wait_started(last, SECTOR_BEATS / 2);
  wait_not_pending();
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_write(REG_GAIN, {20'h0, 4'd3, 8'd90});
  apb_write(REG_CTRL, CTRL_COMMIT);
  wait_done();
  $display("last beat in cycle %0d, out in cycle %0d, copy in cycle %0d", last.last_in_cycle,
           last.last_out_cycle, copy_cycle);
  if (copy_cycle <= last.last_in_cycle) test_fail("the commit copied before the input stopped");
  sink_mode = SINK_RANDOM;
endtask

// Every register after reset, then legal and refused writes of every kind
task automatic test_regs();
  logic [31:0] value;
  logic [11:0] address;
  logic [11:0] pool[$];
  start_run(0, 10);

  // Reset values
  apb_read(REG_ID, value);
  apb_read(REG_CTRL, value);
  apb_read(REG_STATUS, value);
  apb_read(REG_GAIN, value);
  apb_read(REG_SECTOR_COUNT, value);
  apb_read(REG_LENGTH_ERROR_COUNT, value);
  for (int i = 0; i < NUM_SETS; i++) apb_read(REG_SET_BASE + 12'(4 * i), value);
  for (int i = 0; i < NUM_BRANCHES; i++) apb_read(REG_MEAN_BASE + 12'(4 * i), value);

  // Unmapped and unaligned reads
  pool = '{12'h018, 12'h0FC, 12'h120, 12'h1FC, 12'h280, 12'hFFC, 12'h001, 12'h102, 12'h203,
           12'h00E, 12'h27E};
  foreach (pool[i]) apb_read(pool[i], value);

  // Legal writes, read back
  apb_write(REG_GAIN, {20'h0, 4'(test_rng.next()), 8'(test_rng.next())});
  for (int i = 0; i < NUM_SETS; i++) apb_write(REG_SET_BASE + 12'(4 * i), test_rng.next());
  for (int i = 0; i < NUM_BRANCHES; i++)
    apb_write(REG_MEAN_BASE + 12'(4 * i), {16'h0, 16'(test_rng.next())});
  for (int i = 0; i < PARAM_WORDS; i++) apb_read(param_address(i), value);

  // Reserved bits, read-only registers, unmapped and unaligned writes
  apb_write(REG_GAIN, 32'h0000_1000 | test_rng.next());
  apb_write(REG_GAIN, 32'h8000_0055);
  apb_write(REG_MEAN_BASE + 12'h10, 32'h0001_0000 | test_rng.next());
  apb_write(REG_MEAN_BASE + 12'h7C, 32'hFFFF_FFFF);
  apb_write(REG_CTRL, 32'h0000_0004);
  apb_write(REG_CTRL, 32'h8000_0001);
  apb_write(REG_ID, 32'h0);
  apb_write(REG_STATUS, 32'hFFFF_FFFF);
  apb_write(REG_SECTOR_COUNT, 32'h5);
  apb_write(REG_LENGTH_ERROR_COUNT, 32'h5);
  apb_write(12'h018, 32'h1);
  apb_write(12'h120, 32'h1);
  apb_write(12'h280, 32'h1);
  apb_write(12'hFFC, 32'h1);
  apb_write(12'h101, 32'h1);
  apb_write(12'h20E, 32'h1);
  apb_write(12'h00D, 32'h1);
  apb_write(12'h006, 32'h1);
  for (int i = 0; i < PARAM_WORDS; i++) apb_read(param_address(i), value);

  // Partial strobes: legal merges, illegal bytes masked off, illegal bytes
  // let in, and no strobe at all
  apb_write(REG_GAIN, 32'hFFFF_F0A5, 4'h1);
  apb_write(REG_GAIN, 32'hFFFF_F3A5, 4'h2);
  apb_write(REG_GAIN, 32'h0000_0000, 4'h4);
  apb_write(REG_GAIN, 32'h0001_0000, 4'h4);
  apb_write(REG_SET_BASE + 12'h4, 32'hDEAD_BEEF, 4'h5);
  apb_write(REG_SET_BASE + 12'h18, 32'h1234_5678, 4'hA);
  apb_write(REG_MEAN_BASE + 12'h20, 32'hFFFF_8001, 4'h3);
  apb_write(REG_MEAN_BASE + 12'h24, 32'hFFFF_7FFF, 4'hC);
  apb_write(REG_MEAN_BASE + 12'h28, 32'h00FF_1234, 4'h6);
  apb_write(REG_MEAN_BASE + 12'h2C, 32'hFFFF_FFFF, 4'h0);
  apb_write(REG_CTRL, 32'hFFFF_FF00, 4'hE);
  apb_write(REG_CTRL, 32'h0000_0001, 4'h0);
  for (int i = 0; i < PARAM_WORDS; i++) apb_read(param_address(i), value);

  // Random accesses over the map
  pool = '{REG_ID, REG_CTRL, REG_STATUS, REG_GAIN, REG_SECTOR_COUNT, REG_LENGTH_ERROR_COUNT,
           REG_SET_BASE, REG_SET_BASE + 12'h1C, REG_MEAN_BASE, REG_MEAN_BASE + 12'h7C,
           REG_MEAN_BASE + 12'h40, 12'h018, 12'h11D, 12'h3FC};
  for (int i = 0; i < 150; i++) begin
    address = test_rng.percent(70) ? pool[test_rng.below(pool.size())] : 12'(test_rng.next());
    if (address == REG_CTRL) value = test_rng.percent(80) ? CTRL_CLEAR : test_rng.next();
    else if (test_rng.percent(60)) value = test_rng.next() & 32'h0000_FFFF;
    else value = test_rng.next();
    if (test_rng.percent(50)) apb_read(address, value);
    else apb_write(address, value, test_rng.percent(60) ? 4'hF : 4'(test_rng.next()));
  end

  // The committed shadow decides a sector
  program_params(random_params());
  apb_read(REG_STATUS, value);
  send(short_sector(random_beats_between(2, 3 * WINDOW_BEATS)));
  program_params(trained_params(seed));
  send(short_sector(random_beats_between(2, 3 * WINDOW_BEATS)));
  finish_test();
endtask

// Counters under traffic, CLEAR at random times and in the cycle a sector
// is counted
task automatic test_counters();
  logic [31:0] value;
  brd_det_tb_sector sector;
  bit aligned;
  int count;
  start_run(10, 10);
  program_params(trained_params(seed));
  count = SMALL ? 10 : 3;
  for (int i = 0; i < count; i++) begin
    if (i == 0) sector = full_sector();
    else if (i % 3 == 1) sector = missing_sector();
    else sector = short_sector(random_beats_between(1, SECTOR_BEATS - 1));
    send(sector);
  end
  while (!all_done()) begin
    repeat (test_rng.range(20, 400)) @(posedge clk);
    case (test_rng.below(4))
      0: apb_write(REG_CTRL, CTRL_CLEAR);
      1: apb_read(REG_LENGTH_ERROR_COUNT, value);
      default: apb_read(REG_SECTOR_COUNT, value);
    endcase
  end
  apb_read(REG_SECTOR_COUNT, value);
  apb_read(REG_LENGTH_ERROR_COUNT, value);

  // A one-beat sector offered at a known cycle is counted in the next, the
  // cycle in which the CLEAR access phase falls
  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    sector = short_sector(1);
    sector.hold_beat = 0;
    send(sector);
    @(posedge clk);
    release_hold(sector);
    @(posedge clk);
    apb_write_now(REG_CTRL, CTRL_CLEAR);
    aligned = sector.last_in_cycle >= 0 && clear_cycle == sector.last_in_cycle + 1;
    $display("last beat in cycle %0d, clear in cycle %0d", sector.last_in_cycle, clear_cycle);
    apb_read(REG_SECTOR_COUNT, value);
    apb_read(REG_LENGTH_ERROR_COUNT, value);
  end
  if (!aligned) test_fail("no CLEAR fell in the cycle a sector was counted");
  finish_test();
endtask

// A write whose setup phase is the cycle after this edge
task automatic apb_write_now(input logic [11:0] address, input logic [31:0] wdata);
  logic [31:0] unused_rdata;
  logic unused_error;
  apb_access(1'b1, address, wdata, 4'hF, unused_rdata, unused_error);
endtask

// Reset while a sector loads and another leaves, then while one only
// leaves, each followed by an access and a first beat in the first cycle
task automatic test_reset_mid();
  brd_det_tb_sector loading;
  logic [31:0] value;
  logic unused_error;
  param_words_t trained;
  start_run(10, 15);
  trained = trained_params(seed);
  program_params(trained);
  send(full_sector());
  loading = full_sector();
  send(loading);
  wait_started(loading, test_rng.range(1, SECTOR_BEATS - 1));
  apply_reset(test_rng.range(1, 5), short_sector(random_beats_between(1, 2 * WINDOW_BEATS)));
  apb_access(1'b1, REG_GAIN, trained[0], 4'hF, value, unused_error);
  program_params(trained);
  loading = full_sector();
  send(loading);
  wait_input_done(loading);
  while (!(started.size() != 0 && started[0] == loading.index && out_beat > 0)) @(posedge clk);
  repeat (test_rng.range(0, 20)) @(posedge clk);
  apply_reset(test_rng.range(1, 5), full_sector());
  apb_access(1'b0, REG_STATUS, 32'h0, 4'h0, value, unused_error);
  apb_read(REG_GAIN, value);
  apb_read(REG_SECTOR_COUNT, value);
  program_params(trained);
  send(short_sector(random_beats_between(2, SECTOR_BEATS - 1)));
  finish_test();
endtask

// Back-to-back sectors with the input never idle and the output never held
task automatic test_perf();
  int count;
  int first_index;
  int last_index;
  longint span;
  longint input_span;
  longint latency;
  longint worst_latency;
  longint latency_sum;
  real per_sector;
  real input_per_sector;
  real steady_per_sector;
  real steady_input_per_sector;
  real mean_latency;
  longint idle_before;
  longint idle_during;
  longint held_before;
  longint held_during;
  idle_pct = 0;
  stall_pct = 0;
  sink_mode = SINK_READY;
  if (!$value$plusargs("PERF_SECTORS=%d", count)) count = PERF_SECTORS_SHORT;
  if (count < 2) test_fail($sformatf("%0d sectors give no sector period", count));
  start_run(0, 0);
  program_params(trained_params(seed));
  first_index = sectors.size();
  for (int i = 0; i < count; i++) begin
    while (source_queue.size() >= 2) @(posedge clk);
    send(full_sector());
    if (i == 0) begin
      wait_started(sectors[first_index]);
      idle_before = input_idle_cycles;
      held_before = output_held_cycles;
    end
  end
  wait_done();
  idle_during = input_idle_cycles - idle_before;
  held_during = output_held_cycles - held_before;
  last_index = sectors.size() - 1;

  // Whole run, first beat in to last beat out
  span = sectors[last_index].last_out_cycle - sectors[first_index].first_cycle + 1;
  input_span = sectors[last_index].last_in_cycle - sectors[first_index].first_cycle + 1;
  per_sector = real'(span) / real'(count);
  input_per_sector = real'(input_span) / real'(count);

  // Steady state, one sector period between the last beats of neighbours
  steady_per_sector = real'(sectors[last_index].last_out_cycle -
                            sectors[first_index].last_out_cycle) / real'(count - 1);
  steady_input_per_sector = real'(sectors[last_index].last_in_cycle -
                                  sectors[first_index].last_in_cycle) / real'(count - 1);

  // Latency between the acceptances of the last beats
  worst_latency = 0;
  latency_sum = 0;
  for (int i = first_index; i <= last_index; i++) begin
    latency = sectors[i].last_out_cycle - sectors[i].last_in_cycle;
    latency_sum += latency;
    if (latency > worst_latency) worst_latency = latency;
  end
  mean_latency = real'(latency_sum) / real'(count);

  $display("PERF %0d sectors: %0.1f cycles a sector first beat in to last beat out, %0.1f on the input",
           count, per_sector, input_per_sector);
  $display("PERF steady state over %0d periods: %0.1f cycles a sector out, %0.1f in", count - 1,
           steady_per_sector, steady_input_per_sector);
  $display("PERF latency from last input beat to last output beat: worst %0d cycles, mean %0.1f",
           worst_latency, mean_latency);
  $display("PERF input idle %0d cycles, output held %0d cycles", idle_during, held_during);
  if (idle_during != 0) test_fail("the input was idle during the performance run");
  if (held_during != 0) test_fail("the output was held during the performance run");
  if (SHIPPED && per_sector > CYCLES_PER_SECTOR_MAX)
    test_fail($sformatf("%0.1f cycles a sector, above %0.0f", per_sector, CYCLES_PER_SECTOR_MAX));
  if (SHIPPED && (steady_per_sector > CYCLES_PER_SECTOR_MAX ||
                  steady_input_per_sector > CYCLES_PER_SECTOR_MAX))
    test_fail($sformatf("%0.1f cycles a sector in steady state, above %0.0f",
                        steady_per_sector > steady_input_per_sector ?
                        steady_per_sector : steady_input_per_sector, CYCLES_PER_SECTOR_MAX));
  if (SHIPPED && worst_latency > LATENCY_MAX)
    test_fail($sformatf("latency %0d cycles, above %0d", worst_latency, LATENCY_MAX));
  finish_test();
endtask

task automatic run_test();
  case (test_name)
    "random": test_random();
    "framing": test_framing();
    "saturated": test_saturated();
    "gain_change": test_gain_change();
    "commit_one_beat": test_commit_one_beat();
    "commit_first_beat": test_commit_first_beat();
    "commit_pending": test_commit_pending();
    "regs": test_regs();
    "counters": test_counters();
    "reset_mid": test_reset_mid();
    "perf": test_perf();
    default: test_fail($sformatf("unknown test %s", test_name));
  endcase
endtask
