// Tests of the equalizer testbench, included in brd_eq_top_tb

// Channel of the reads: SNR in hundredths of a dB, PW50 in hundredths of a
// bit
localparam int DEFAULT_SNR = 2400;
localparam int DEFAULT_PW50 = 200;
localparam real DEFAULT_JITTER_SHARE = 0.5;

// A shipped read is about 4,700 input beats, so the small configurations
// run more reads, and the shipped one cuts most reads short
localparam bit SMALL = CFG_N_BITS <= 4096;
localparam int MARK_END_BEATS = (PREAMBLE_BITS + MARK_BITS) / 8;
localparam int PROBE_BEATS = MARK_END_BEATS + 24;
localparam int SHORT_BEATS = SMALL ? 0 : 1200;
localparam int PERF_READS_SHORT = 4;
localparam int ALIGN_TRIES = 4;
localparam int LATENCY_MAX = 64;
localparam real PERF_SHARE_MIN = 0.99;
localparam int IDLE_GAP = 400;
localparam int LENGTH_LIMIT = 40;

function automatic channel_t cut_channel(input int beats);
  channel_t channel;
  channel = default_channel();
  channel.truncate = beats;
  return channel;
endfunction

function automatic channel_t period_channel(input real period, input int beats = SHORT_BEATS);
  channel_t channel;
  channel = cut_channel(beats);
  channel.period = period;
  return channel;
endfunction

// MMSE coefficients of the channel, loaded into the next read
task automatic load_mmse();
  int coef[];
  mmse_coefficients(coef);
  load_coefficients(coef);
endtask

// Sends a read and keeps it
task automatic send_read(input string kind_name, input channel_t channel,
                         output brd_eq_tb_read read, input bit tlast = 1'b1);
  make_read(kind_name, channel, read, tlast);
  send(read);
endtask

// The first sector that a read opened
function automatic brd_eq_tb_sector sector_of(input brd_eq_tb_read read);
  foreach (sectors[i]) if (sectors[i].read_index == read.index && sectors[i].first_beat == 0)
    return sectors[i];
  return null;
endfunction

// Register writes that steer only later reads wait until the reads sent
// before them have taken their first beat
task automatic wait_queue_started();
  while (source_queue.size() != 0) @(posedge clk);
  if (reads.size() != 0) wait_started(reads[reads.size()-1]);
endtask

// Random framing, periods within +/-0.2%, register changes and loads while
// reads stream
task automatic test_random();
  int count;
  int draw;
  int coef[];
  channel_t channel;
  start_run(20, 25);
  load_mmse();
  count = reads_or(SMALL ? 12 : 3);
  for (int i = 0; i < count; i++) begin
    channel = period_channel(1.0 + real'(test_rng.range(-20, 20)) / 10000.0, 0);
    draw = i == 0 ? 0 : int'(test_rng.below(100));
    if (draw < 55) begin
      send_channel("full", channel);
    end else if (draw < 67) begin
      channel.truncate = test_rng.range(PROBE_BEATS, PROBE_BEATS + (SMALL ? SECTOR_BEATS : 600));
      send_channel("short", channel);
    end else if (draw < 75) begin
      channel.truncate = test_rng.range(1, MARK_END_BEATS - 30);
      send_channel("early_end", channel);
    end else if (draw < 81) begin
      channel.mark = 0;
      channel.truncate = PROBE_BEATS + 40;
      send_channel("no_mark", channel);
    end else if (draw < 91) begin
      apb_write(REG_LOOP_GAIN, loop_gain_word(test_rng.range(6, 10), test_rng.range(8, 12),
                                              test_rng.range(8, 12), test_rng.range(12, 16)));
      apb_write(REG_LMS, lms_word(test_rng.percent(60), test_rng.range(6, 12)));
      send_channel("full_regs", channel);
    end else begin
      mmse_coefficients(coef);
      coef[test_rng.below(CFG_N_TAPS)] += test_rng.range(-8, 8);
      load_coefficients(coef);
      send_channel("full_load", channel);
    end
  end
  finish_test();
endtask

// Every outcome of the event table
task automatic test_events();
  brd_eq_tb_read read;
  channel_t channel;
  int limit;
  start_run(10, 15);
  load_mmse();
  send_channel("full", default_channel());

  // Sync misses: the preamble through the SYNC beats, a read that ends in
  // them, one that ends before ACQ and one with no formed beat
  channel = cut_channel(PROBE_BEATS + 60);
  channel.mark = 0;
  send_channel("miss_sync_beats", channel);
  channel = cut_channel(110);
  channel.gate = 0;
  send_channel("miss_early_end", channel);
  send_channel("miss_in_zps", cut_channel(40));
  send_channel("one_beat", cut_channel(1));

  // Short read
  send_channel("short", cut_channel(PROBE_BEATS + int'(test_rng.below(SMALL ? 40 : 400))));

  // Length errors: a read cut at READ_BEATS_MAX whose next beat starts a
  // new read, a tlast on exactly that beat, no tlast at all, and a read cut
  // twice. Gate 0 gives the longest reads.
  limit = 120;
  wait_queue_started();
  apb_write(REG_READ_BEATS_MAX, 32'(limit));
  channel = cut_channel(limit + 40);
  channel.gate = 0;
  send_channel("cut_at_limit", channel);
  channel.truncate = limit;
  send_channel("tlast_at_limit", channel);
  send_read("no_tlast", channel, read, 1'b0);
  channel.truncate = 0;
  make_read("cut_twice", channel, read);
  wait_queue_started();
  limit = (read.beats - 3) / 2;
  apb_write(REG_READ_BEATS_MAX, 32'(limit));
  send(read);
  wait_input_done(read);
  apb_write(REG_READ_BEATS_MAX, 32'(READ_BEATS_RESET));
  send_channel("full", default_channel());
  finish_test();
endtask

// Reads from initial phases across a bit period. The channel draws the
// phase from its seed, so sixteen seeds and gates spread it.
task automatic test_phases();
  channel_t channel;
  logic [31:0] value;
  start_run(10, 10);
  load_mmse();
  for (int i = 0; i < 16; i++) begin
    channel = cut_channel(SMALL ? 0 : PROBE_BEATS + 80);
    channel.gate = 16 * i + int'(test_rng.below(16));
    send_channel("phase", channel);
    wait_done();
    apb_read(REG_ZPS_PHASE, value);
    cover_phase_word(value);
    $display("read %0d gate %0d: ZPS phase %0d delta %0d", i, channel.gate,
             sign_extend(value & 32'hFFF, 12), sign_extend(value >> 16, 12));
  end
  finish_test();
endtask

// Every carried decision state: shorter marks end inside the written one,
// so both the last mark bits and the first data bits change, and flipped
// last pattern bits give the other states at the full length
task automatic test_decision_state();
  int lengths[$];
  logic [31:0] pattern;
  int thresh;
  start_run(10, 15);
  load_mmse();
  lengths = '{32, 31, 30, 29, 28, 27, 26, 25, 24};
  foreach (lengths[i]) begin
    wait_queue_started();
    thresh = SYNC_THRESH_PER_TARGET0 * TARGET0_RESET * lengths[i] / 32;
    apb_write(REG_SYNC_CTRL, sync_ctrl_word(lengths[i], thresh));
    send_channel($sformatf("mark_%0d", lengths[i]), cut_channel(SMALL ? 0 : PROBE_BEATS + 60));
  end
  for (int flip = 1; flip < 4; flip++) begin
    wait_queue_started();
    pattern = WRITTEN_MARK ^ (32'(flip) << 30);
    apb_write(REG_SYNC_PATTERN, pattern);
    apb_write(REG_SYNC_CTRL, sync_ctrl_word(32, SYNC_THRESH_PER_TARGET0 * TARGET0_RESET * 3 / 4));
    send_channel($sformatf("flip_%0d", flip), cut_channel(SMALL ? 0 : PROBE_BEATS + 60));
  end
  finish_test();
endtask

// Offsets of -0.2%, 0 and +0.2%, then T at both ends of its range and past
// them, and FREQ_INIT inside each span between those points with the
// channel at that period
task automatic test_offsets();
  real periods[3];
  int freqs[3];
  start_run(10, 15);
  load_mmse();
  periods = '{0.998, 1.0, 1.002};
  foreach (periods[i]) send_channel("offset", period_channel(periods[i]));
  wait_queue_started();
  apb_write(REG_FREQ_INIT, 32'(FREQ_MIN));
  send_channel("lowest", period_channel(0.9375));
  send_channel("below_lowest", period_channel(0.93));
  wait_queue_started();
  apb_write(REG_FREQ_INIT, 32'(FREQ_MAX));
  send_channel("highest", period_channel(1.0625));
  send_channel("above_highest", period_channel(1.07));
  freqs = '{1000000, 1047000, 1080000};
  foreach (freqs[i]) begin
    wait_queue_started();
    apb_write(REG_FREQ_INIT, 32'(freqs[i]));
    send_channel("between", period_channel(real'(freqs[i]) / 1048576.0));
  end
  wait_queue_started();
  apb_write(REG_FREQ_INIT, RESET_FREQ_INIT);
  send_channel("nominal", period_channel(1.0));
  finish_test();
endtask

// A mark at each offset of a beat, and with end_reads a read that ends in
// each position right after its mark. The end read repeats the probe's
// channel cut just past beat m_f; with LMS off and no load pending, its
// beats up to there are the probe's.
task automatic test_mark_positions(input bit end_reads);
  brd_eq_tb_read probe;
  brd_eq_tb_read ending;
  brd_eq_tb_sector sector;
  channel_t channel;
  bit offsets_seen[8];
  bit ends_seen[8];
  int offset;
  int mark_beat;
  int cut;
  longint position;
  int period;
  int timing_error;
  int mode;
  int last_mark;
  int last_next;
  int seen;
  start_run(5, 10);
  load_mmse();
  send_channel("first", cut_channel(PROBE_BEATS));
  wait_done();
  for (int gate = 100; gate < 132; gate++) begin
    channel = cut_channel(PROBE_BEATS);
    channel.gate = gate;
    send_read("probe", channel, probe);
    wait_started(probe);
    sector = sector_of(probe);
    if (sector == null || !sector.found()) begin
      wait_done();
      continue;
    end
    offset = sector.k_end() % 8;
    offsets_seen[offset] = 1'b1;
    mark_beat = sector.outcome[BRD_EQ_OUT_MARK_BEAT];
    if (end_reads && !ends_seen[7-offset] &&
        brd_eq_dpi_trace(sector.slot, mark_beat, position, period, timing_error, mode,
                         last_mark) >= 0 &&
        brd_eq_dpi_trace(sector.slot, mark_beat + 1, position, period, timing_error, mode,
                         last_next) >= 0) begin
      cut = last_mark / 8 + 1;
      if (last_next > 8 * cut - 1) begin
        channel.truncate = cut;
        make_read("end_after_mark", channel, ending, 1'b1, probe.seed);
        send(ending);
        wait_started(ending);
        sector = sector_of(ending);
        $display("gate %0d: mark offset %0d, cut at %0d beats gives %0d data samples in %0d beats",
                 gate, offset, cut, sector.data_samples(), sector.out_beats);
        if (sector.found() && sector.out_beats == 1 && sector.data_samples() < 8)
          ends_seen[sector.data_samples()] = 1'b1;
      end
    end
    wait_done();
    seen = 0;
    for (int i = 0; i < 8; i++) if (offsets_seen[i] && (ends_seen[i] || !end_reads)) seen++;
    if (seen == 8) break;
  end
  for (int i = 0; i < 8; i++) begin
    if (!offsets_seen[i]) test_fail($sformatf("no read put its mark at offset %0d", i));
    if (end_reads && !ends_seen[i])
      test_fail($sformatf("no read ended with %0d data samples after its mark", i));
  end
  finish_test();
endtask

// Reads back to back, the next one taken while the pipeline holds the last
// one, and the output held for a while in the middle. At the end six reads
// of a few beats meet a held output, so that a first beat waits for a free
// parameter slot.
task automatic test_back_to_back();
  brd_eq_tb_read read;
  int count;
  start_run(0, 0);
  load_mmse();
  count = reads_or(SMALL ? 6 : 3);
  for (int i = 0; i < count; i++) begin
    send_read("back_to_back", cut_channel(SMALL ? 0 : 900), read);
    if (i == 1) begin
      wait_started(read, read.beats / 2);
      watchdog_paused = 1'b1;
      sink_mode = SINK_HOLD;
      repeat (300) @(posedge clk);
      sink_mode = SINK_RANDOM;
      stall_pct = 20;
      watchdog_paused = 1'b0;
    end
  end
  wait_done();
  watchdog_paused = 1'b1;
  sink_mode = SINK_HOLD;
  for (int i = 0; i < 6; i++) send_channel("few_beats", cut_channel(3));
  repeat (300) @(posedge clk);
  sink_mode = SINK_RANDOM;
  watchdog_paused = 1'b0;
  finish_test();
endtask

// Starts an APB access and releases the held first beat of a read so that
// the beat is offered 'offset' cycles after the setup cycle of the access
// (negative when the setup comes after it), and tells whether the beat was
// taken in that cycle
task automatic access_at_first_beat(input brd_eq_tb_read read, input int offset, input bit write,
                                    input logic [11:0] address, input logic [31:0] word,
                                    output bit aligned);
  logic [31:0] unused_rdata;
  logic unused_error;
  brd_eq_tb_sector sector;
  @(posedge clk);
  fork
    begin
      repeat (offset < 1 ? 1 - offset : 0) @(posedge clk);
      apb_access(write, address, word, 4'hF, unused_rdata, unused_error);
    end
    begin
      repeat (offset > 1 ? offset - 1 : 0) @(posedge clk);
      release_hold(read);
    end
  join
  wait_started(read);
  sector = sector_of(read);
  aligned = sector != null && sector.first_cycle == apb_cycle - 1 + offset;
endtask

// Writes a register so that its access phase falls in the cycle in which
// the held first beat of a read is offered
task automatic ctrl_at_first_beat(input brd_eq_tb_read read, input logic [31:0] word,
                                  input logic [11:0] address, output bit aligned);
  access_at_first_beat(read, 1, 1'b1, address, word, aligned);
endtask

// COEF_LOAD in mid-traffic, in the cycle of a first beat, while one is
// pending, with CLEAR, and passed on by a read with no formed beat
task automatic test_coef_load();
  brd_eq_tb_read first;
  brd_eq_tb_read held;
  int coef[];
  bit aligned;
  logic [31:0] status;
  start_run(5, 15);
  mmse_coefficients(coef);
  send_read("first", cut_channel(SMALL ? 0 : 700), first);
  wait_started(first, first.beats / 2);
  load_coefficients(coef);
  apb_read(REG_STATUS, status);
  if (status[0] !== 1'b1) test_fail("COEF_LOAD not pending after its write");
  apb_write(REG_CTRL, CTRL_COEF_LOAD);
  send_channel("takes_load", cut_channel(SMALL ? 0 : 700));
  wait_done();

  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    coef[MAIN_TAP+1] += 3;
    for (int i = 0; i < CFG_N_TAPS; i++) apb_write(coef_address(i), 32'(coef[i]) & 32'h3FF);
    make_read("held", cut_channel(PROBE_BEATS), held);
    held.hold_beat = 0;
    send(held);
    ctrl_at_first_beat(held, CTRL_COEF_LOAD, REG_CTRL, aligned);
    $display("COEF_LOAD in cycle %0d, first beat in cycle %0d", apb_cycle, held.first_cycle);
  end
  if (!aligned) test_fail("no COEF_LOAD fell in the cycle of a first beat");
  send_channel("after_held", cut_channel(SMALL ? 0 : 700));
  wait_done();

  // A read with no formed beat hands its load on
  coef[MAIN_TAP-1] -= 2;
  load_coefficients(coef);
  apb_write(REG_CTRL, CTRL_COEF_LOAD | CTRL_CLEAR);
  send_channel("one_beat", cut_channel(1));
  send_channel("after_one_beat", cut_channel(SMALL ? 0 : 700));
  finish_test();
endtask

// Register writes during a read steer the next one, including a write in
// the cycle of a first beat
task automatic test_regs_mid_read();
  brd_eq_tb_read first;
  brd_eq_tb_read held;
  bit aligned;
  start_run(10, 10);
  load_mmse();
  send_read("first", cut_channel(SMALL ? 0 : 900), first);
  wait_started(first, first.beats / 3);
  apb_write(REG_LOOP_GAIN, loop_gain_word(7, 9, 9, 13));
  apb_write(REG_TARGET, target_word(TARGET0_RESET + 1, 2 * TARGET0_RESET - 2, TARGET0_RESET));
  apb_write(REG_SYNC_CTRL, sync_ctrl_word(32, SYNC_THRESH_PER_TARGET0 * TARGET0_RESET - 100));
  apb_write(REG_FREQ_INIT, 32'(1048576 + 1000));
  apb_write(REG_MODE, mode_word(30, 40));
  apb_write(REG_ZPS, zps_word(6, 4, 10));
  apb_write(REG_LMS, lms_word(1'b1, 9));
  send_channel("second", cut_channel(SMALL ? 0 : 900));

  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    make_read("held", cut_channel(PROBE_BEATS + 40), held);
    held.hold_beat = 0;
    send(held);
    ctrl_at_first_beat(held, loop_gain_word(8, 10, 10, 14 + attempt), REG_LOOP_GAIN, aligned);
    $display("LOOP_GAIN write in cycle %0d, first beat in cycle %0d", apb_cycle, held.first_cycle);
  end
  if (!aligned) test_fail("no register write fell in the cycle of a first beat");
  send_channel("steered", cut_channel(SMALL ? 0 : 900));
  finish_test();
endtask

// LMS over many reads: the held tap and the difference of its neighbours
// stay as loaded
task automatic test_lms();
  int coef[];
  int count;
  logic [31:0] value;
  int live[];
  start_run(5, 10);
  mmse_coefficients(coef);
  coef[MAIN_TAP-1] += 5;
  load_coefficients(coef);
  apb_write(REG_LMS, lms_word(1'b1, test_rng.range(6, 9)));
  count = reads_or(SMALL ? 12 : 4);
  live = new[CFG_N_TAPS];
  for (int i = 0; i < count; i++) begin
    send_channel("lms", period_channel(1.0 + real'(test_rng.range(-20, 20)) / 10000.0,
                                       SMALL ? 0 : 1500));
    wait_done();
    for (int tap = 0; tap < CFG_N_TAPS; tap++) begin
      apb_read(coef_live_address(tap), value);
      live[tap] = int'(value);
    end
    $display("read %0d: taps %p", i, live);
    if (live[MAIN_TAP] != coef[MAIN_TAP])
      test_fail($sformatf("held tap %0d, loaded %0d", live[MAIN_TAP], coef[MAIN_TAP]));
    if (live[MAIN_TAP-1] - live[MAIN_TAP+1] != coef[MAIN_TAP-1] - coef[MAIN_TAP+1])
      test_fail($sformatf("neighbour difference %0d, loaded %0d",
                          live[MAIN_TAP-1] - live[MAIN_TAP+1], coef[MAIN_TAP-1] - coef[MAIN_TAP+1]));
  end
  finish_test();
endtask

// Every register after reset, then legal and refused writes of every kind
task automatic test_regs();
  logic [31:0] value;
  logic [11:0] address;
  logic [11:0] pool[$];
  logic [31:0] values[$];
  logic [11:0] targets[$];
  start_run(0, 10);

  // Reset values
  for (int offset = 0; offset <= 'h44; offset += 4) apb_read(12'(offset), value);
  for (int i = 0; i < CFG_N_TAPS; i++) apb_read(coef_address(i), value);
  for (int i = 0; i < CFG_N_TAPS; i++) apb_read(coef_live_address(i), value);

  // Unmapped and unaligned reads
  pool = '{12'h048, 12'h0FC, coef_address(CFG_N_TAPS), 12'h1FC, coef_live_address(CFG_N_TAPS),
           12'hFFC, 12'h001, 12'h102, 12'h203, 12'h00E, 12'h046};
  foreach (pool[i]) apb_read(pool[i], value);

  // Legal writes at the edges of each field, read back
  targets = '{REG_FREQ_INIT, REG_FREQ_INIT, REG_LOOP_GAIN, REG_LOOP_GAIN, REG_TARGET, REG_ZPS,
              REG_ZPS, REG_MODE, REG_MODE, REG_SYNC_PATTERN, REG_SYNC_CTRL, REG_SYNC_CTRL, REG_LMS,
              REG_READ_BEATS_MAX, REG_READ_BEATS_MAX};
  values = '{32'(FREQ_MIN), 32'(FREQ_MAX), loop_gain_word(31, 0, 31, 0), 32'h1F1F_1F1F,
              target_word(-128, 127, -1), zps_word(1, 2, 255), zps_word(16, 7, 0),
              mode_word(0, 1), mode_word(1023, 1023), test_rng.next(), sync_ctrl_word(3, 1),
              sync_ctrl_word(32, 16383), lms_word(1'b1, 15), 32'd1, 32'd65535};
  foreach (targets[i]) begin
    apb_write(targets[i], values[i]);
    apb_read(targets[i], value);
  end
  for (int i = 0; i < CFG_N_TAPS; i++) apb_write(coef_address(i), test_rng.next() & 32'h3FF);
  for (int i = 0; i < CFG_N_TAPS; i++) apb_read(coef_address(i), value);

  // Illegal values, reserved bits, read-only registers, unmapped and
  // unaligned writes
  targets = '{REG_FREQ_INIT, REG_FREQ_INIT, REG_FREQ_INIT, REG_LOOP_GAIN, REG_LOOP_GAIN,
              REG_TARGET, REG_ZPS, REG_ZPS, REG_ZPS, REG_ZPS, REG_ZPS, REG_ZPS, REG_MODE, REG_MODE,
              REG_MODE, REG_SYNC_CTRL, REG_SYNC_CTRL, REG_SYNC_CTRL, REG_SYNC_CTRL, REG_LMS,
              REG_LMS, REG_READ_BEATS_MAX, REG_READ_BEATS_MAX, coef_address(0), REG_CTRL, REG_CTRL,
              REG_ID, REG_STATUS, REG_READ_COUNT, REG_SYNC_MISS_COUNT, REG_SHORT_READ_COUNT,
              REG_LENGTH_ERROR_COUNT, REG_FINAL_T, REG_ZPS_PHASE, coef_live_address(0), 12'h048,
              12'h0FC, coef_address(CFG_N_TAPS), 12'hFFC, 12'h00D, 12'h006, 12'h102};
  values = '{32'(FREQ_MIN - 1), 32'(FREQ_MAX + 1), 32'h0030_0000, 32'h0000_0020, 32'h8000_0000,
              32'h0100_0000, zps_word(0, 4, 0), zps_word(17, 7, 0), zps_word(4, 1, 0),
              zps_word(4, 0, 0), zps_word(5, 2, 0), 32'h0100_0008 | zps_word(4, 5, 0),
              mode_word(24, 0), 32'h0000_0400, 32'h0400_0000, sync_ctrl_word(2, 100),
              sync_ctrl_word(33, 100), sync_ctrl_word(32, 0), 32'h0000_0040 | sync_ctrl_word(32, 5),
              32'h0000_0002, 32'h0000_1000, 32'd0, 32'h0001_0000, 32'h0000_0400, 32'h0000_0004,
              32'h8000_0000, 32'h0, 32'h1, 32'h5, 32'h5, 32'h5, 32'h5, 32'h1, 32'h1, 32'h1, 32'h1,
              32'h1, 32'h1, 32'h1, 32'h1, 32'h1, 32'h1};
  foreach (targets[i]) apb_write(targets[i], values[i]);
  for (int offset = 0; offset <= 'h44; offset += 4) apb_read(12'(offset), value);

  // Partial strobes: legal merges, illegal bytes masked off, illegal bytes
  // let in, and no strobe at all
  apb_write(REG_FREQ_INIT, 32'hFFFF_0123, 4'h3);
  apb_write(REG_FREQ_INIT, 32'h0010_0000, 4'h4);
  apb_write(REG_LOOP_GAIN, 32'hFF0B_FFFF, 4'h4);
  apb_write(REG_LOOP_GAIN, 32'h20FF_FFFF, 4'h8);
  apb_write(REG_TARGET, 32'hFF11_2233, 4'h7);
  apb_write(REG_TARGET, 32'h0100_0000, 4'h8);
  apb_write(REG_ZPS, 32'h0000_0010, 4'h1);
  apb_write(REG_ZPS, 32'h0000_0700, 4'h2);
  apb_write(REG_ZPS, 32'h0000_0300, 4'h2);
  apb_write(REG_MODE, 32'h0000_0000, 4'hC);
  apb_write(REG_MODE, 32'h0020_0000, 4'h4);
  apb_write(REG_SYNC_PATTERN, 32'h1234_5678, 4'h5);
  apb_write(REG_SYNC_CTRL, 32'h0000_0010, 4'h1);
  apb_write(REG_SYNC_CTRL, 32'h0000_0000, 4'hC);
  apb_write(REG_LMS, 32'h0000_0301, 4'h3);
  apb_write(REG_READ_BEATS_MAX, 32'h0000_0000, 4'h3);
  apb_write(REG_READ_BEATS_MAX, 32'hFFFF_1234, 4'h2);
  apb_write(coef_address(MAIN_TAP), 32'hFFFF_FF80, 4'h1);
  apb_write(coef_address(MAIN_TAP), 32'h0000_0400, 4'h2);
  apb_write(REG_SYNC_PATTERN, 32'hFFFF_FFFF, 4'h0);
  apb_write(REG_CTRL, 32'hFFFF_FF00, 4'hE);
  apb_write(REG_CTRL, 32'h0000_0001, 4'h0);
  apb_write(REG_CTRL, 32'h0000_0002, 4'h1);
  for (int offset = 0; offset <= 'h44; offset += 4) apb_read(12'(offset), value);
  for (int i = 0; i < CFG_N_TAPS; i++) apb_read(coef_address(i), value);

  // Random accesses over the map
  pool = '{REG_ID, REG_CTRL, REG_STATUS, REG_FREQ_INIT, REG_LOOP_GAIN, REG_TARGET, REG_ZPS,
           REG_MODE, REG_SYNC_PATTERN, REG_SYNC_CTRL, REG_LMS, REG_READ_BEATS_MAX, REG_READ_COUNT,
           REG_FINAL_T, REG_ZPS_PHASE, coef_address(0), coef_address(CFG_N_TAPS - 1),
           coef_live_address(MAIN_TAP), 12'h048, 12'h11D, 12'h3FC};
  for (int i = 0; i < 200; i++) begin
    address = test_rng.percent(75) ? pool[test_rng.below(pool.size())] : 12'(test_rng.next());
    if (address == REG_CTRL) value = test_rng.percent(80) ? CTRL_CLEAR : test_rng.next();
    else if (test_rng.percent(50)) value = test_rng.next() & 32'h0000_03FF;
    else if (test_rng.percent(50)) value = test_rng.next() & 32'h003F_FFFF;
    else value = test_rng.next();
    if (test_rng.percent(40)) apb_read(address, value);
    else apb_write(address, value, test_rng.percent(60) ? 4'hF : 4'(test_rng.next()));
  end

  // Back to the defaults for a read, which checks what the registers steer
  apply_reset(RESET_CYCLES);
  load_mmse();
  apb_write(REG_SYNC_CTRL, sync_ctrl_word(32, SYNC_THRESH_PER_TARGET0 * TARGET0_RESET - 50));
  send_channel("after_regs", cut_channel(PROBE_BEATS + 40));
  finish_test();
endtask

// Counters under traffic, CLEAR at random times and in the cycle a read is
// counted
task automatic test_counters();
  logic [31:0] value;
  brd_eq_tb_read read;
  brd_eq_tb_sector sector;
  channel_t channel;
  bit aligned;
  int count;
  logic unused_error;
  start_run(10, 10);
  load_mmse();
  count = SMALL ? 10 : 6;
  for (int i = 0; i < count; i++) begin
    channel = cut_channel(0);
    case (i % 4)
      0: channel.truncate = SMALL ? 0 : PROBE_BEATS + 60;
      1: channel.mark = 0;
      2: channel.truncate = test_rng.range(1, 60);
      default: channel.truncate = PROBE_BEATS + int'(test_rng.below(40));
    endcase
    if (channel.mark == 0) channel.truncate = PROBE_BEATS + 30;
    send_channel("counted", channel);
  end
  while (!all_done()) begin
    repeat (test_rng.range(20, 300)) @(posedge clk);
    case (test_rng.below(4))
      0: apb_write(REG_CTRL, CTRL_CLEAR);
      1: apb_read(REG_SYNC_MISS_COUNT, value);
      2: apb_read(REG_SHORT_READ_COUNT, value);
      default: apb_read(REG_READ_COUNT, value);
    endcase
  end
  wait_done();

  // A one-beat sector held at the output and taken in a known cycle is
  // counted in the next, the cycle in which the CLEAR access phase falls
  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done();
    watchdog_paused = 1'b1;
    sink_mode = SINK_HOLD;
    send_read("one_beat", cut_channel(1), read);
    while (!(m_axis_tvalid === 1'b1 && started.size() != 0)) @(posedge clk);
    sector = sectors[started[0]];
    #1 sink_mode = SINK_PULSE;
    @(posedge clk);
    apb_access(1'b1, REG_CTRL, CTRL_CLEAR, 4'hF, value, unused_error);
    watchdog_paused = 1'b0;
    sink_mode = SINK_RANDOM;
    aligned = sector.last_out_cycle >= 0 && clear_cycle == sector.last_out_cycle + 1;
    $display("last beat out in cycle %0d, clear in cycle %0d", sector.last_out_cycle, clear_cycle);
    check_readback();
  end
  if (!aligned) test_fail("no CLEAR fell in the cycle a read was counted");
  finish_test();
endtask

// Reset while a read loads and another leaves, then while one only leaves,
// and during an APB access, each followed by a first beat and an access in
// the first cycle after reset
task automatic test_reset_mid();
  brd_eq_tb_read loading;
  brd_eq_tb_read first;
  brd_eq_tb_sector sector;
  logic [31:0] value;
  logic unused_error;
  start_run(10, 15);
  load_mmse();
  send_channel("before", cut_channel(SMALL ? 0 : 600));
  send_read("loading", cut_channel(SMALL ? 0 : 600), loading);
  wait_started(loading, test_rng.range(1, loading.beats - 1));
  make_read("after_reset", cut_channel(PROBE_BEATS + 20), first);
  apply_reset(test_rng.range(1, 5), first);
  apb_access(1'b1, REG_LOOP_GAIN, loop_gain_word(7, 10, 10, 14), 4'hF, value, unused_error);
  load_mmse();
  send_read("leaving", cut_channel(SMALL ? 0 : 600), loading);
  wait_input_done(loading);
  sector = sector_of(loading);
  while (sector.last_out_cycle < 0 && !(started.size() != 0 && started[0] == sector.index &&
                                         out_beat > 0))
    @(posedge clk);
  repeat (test_rng.range(0, 3)) @(posedge clk);
  if (sector.last_out_cycle >= 0) $display("the sector left before the reset");
  make_read("after_reset", cut_channel(PROBE_BEATS + 20), first);
  apply_reset(test_rng.range(1, 5), first);
  apb_access(1'b0, REG_STATUS, 32'h0, 4'h0, value, unused_error);
  apb_read(REG_LOOP_GAIN, value);
  apb_read(REG_READ_COUNT, value);
  wait_done();

  // An access held through a reset is answered from the reset state
  apb_write(REG_LOOP_GAIN, loop_gain_word(6, 9, 9, 12));
  fork
    apb_read(REG_LOOP_GAIN, value);
    apply_reset(3);
  join
  if (value !== RESET_LOOP_GAIN)
    test_fail($sformatf("read held through reset gave 0x%08h", value));
  load_mmse();
  send_channel("last", cut_channel(SMALL ? 0 : 600));
  finish_test();
endtask

// Back-to-back reads with the input never idle and the output never held,
// first with the ADC 0.2% fast, then 0.2% slow
task automatic test_perf();
  int count;
  real periods[2];
  brd_eq_tb_read first;
  brd_eq_tb_read last;
  longint idle_before;
  longint held_before;
  longint offered_before;
  longint ready_before;
  longint span_before;
  longint valid_before;
  real ready_share;
  real valid_share;
  bit failed;
  idle_pct = 0;
  stall_pct = 0;
  sink_mode = SINK_READY;
  if (!$value$plusargs("PERF_READS=%d", count)) count = PERF_READS_SHORT;
  start_run(0, 0);
  load_mmse();
  measure_latency = 1'b1;
  periods = '{1.002, 0.998};
  failed = 1'b0;
  foreach (periods[p]) begin
    for (int i = 0; i < count; i++) begin
      make_read("perf", period_channel(periods[p], 0), last);
      send(last);
      if (i == 0) begin
        first = last;
        wait_started(first);
        idle_before = input_idle_cycles;
        held_before = output_held_cycles;
        offered_before = perf_offered;
        ready_before = perf_ready;
        span_before = perf_span;
        valid_before = perf_valid;
      end
    end
    wait_done(1'b0);
    ready_share = real'(perf_ready - ready_before) / real'(perf_offered - offered_before);
    valid_share = real'(perf_valid - valid_before) / real'(perf_span - span_before);
    $display("PERF period %0.3f, %0d reads: s_axis_tready high in %0.4f of %0d cycles, m_axis_tvalid high in %0.4f of %0d sector cycles",
             periods[p], count, ready_share, perf_offered - offered_before, valid_share,
             perf_span - span_before);
    $display("PERF input idle %0d cycles, output held %0d cycles", input_idle_cycles - idle_before,
             output_held_cycles - held_before);
    if (input_idle_cycles != idle_before) test_fail("the input was idle during the performance run");
    if (output_held_cycles != held_before) test_fail("the output was held during the performance run");
    if (periods[p] > 1.0 && ready_share < PERF_SHARE_MIN) begin
      $display("TEST FAILED: s_axis_tready high in %0.4f of the cycles, below %0.2f", ready_share,
               PERF_SHARE_MIN);
      failed = 1'b1;
    end
    if (periods[p] < 1.0 && valid_share < PERF_SHARE_MIN) begin
      $display("TEST FAILED: m_axis_tvalid high in %0.4f of the sector cycles, below %0.2f",
               valid_share, PERF_SHARE_MIN);
      failed = 1'b1;
    end
  end
  $display("PERF latency of %0d data beats: worst %0d cycles, %0d above %0d", latency_beats,
           latency_worst, latency_over, LATENCY_MAX);
  if (latency_over != 0) test_fail($sformatf("%0d data beats above %0d cycles", latency_over, LATENCY_MAX));
  if (failed) test_fail("throughput below its figure");
  finish_test();
endtask

task automatic wait_held(input brd_eq_tb_read read);
  while (!(source_current == read.index && source_beat == read.hold_beat)) @(posedge clk);
endtask

// Holds the input of a read before its beat 'beat' for 'gap' cycles. It
// returns at once when the driver has already passed that beat.
task automatic idle_before(input brd_eq_tb_read read, input int beat, input int gap);
  if (beat <= 0 || beat >= read.beats) return;
  if (read.last_in_cycle >= 0 || (source_current == read.index && source_beat > beat)) begin
    $display("%s: beat %0d already sent, no idle there", read.describe(), beat);
    return;
  end
  read.released = 1'b0;
  read.hold_beat = beat;
  watchdog_limit += gap;
  wait_held(read);
  repeat (gap) @(posedge clk);
  release_hold(read);
  $display("cycle %0d: %s resumes at beat %0d after %0d idle cycles", cycle, read.describe(), beat,
           gap);
endtask

// Input beats of a sector up to the one that output beat b needs, or 0
// when the beat carries no data
function automatic int needed_beats(input brd_eq_tb_sector sector, input int b);
  int beat;
  beat = sector.last_input_beat(b);
  if (beat == -2) test_fail($sformatf("no trace of %s beat %0d", sector.describe(), b));
  return beat < 0 ? 0 : beat + 1;
endfunction

// Sends a read and idles its input right after the input beat that holds
// the last sample of each listed output beat (counted from the end for a
// negative index), after the one that completes its interpolated beat, and
// after the one that tells it is not the last
task automatic send_with_idles(input string kind_name, input channel_t channel,
                               input int out_beats[$], input int gap);
  brd_eq_tb_read read;
  brd_eq_tb_sector sector;
  int beats[$];
  int beat;
  send_read(kind_name, channel, read);
  wait_started(read);
  sector = sector_of(read);
  if (sector == null || !sector.found()) begin
    $display("%s found no mark", read.describe());
    return;
  end
  foreach (out_beats[i]) begin
    beat = out_beats[i] < 0 ? sector.out_beats + out_beats[i] : out_beats[i];
    if (beat < 0 || beat >= sector.out_beats) continue;
    beats.push_back(needed_beats(sector, beat));
    beats.push_back(sector.beat_input_beat(sector.last_data_beat(beat)) + 1);
    beats.push_back(sector.tlast_input_beat(beat) + 1);
  end
  beats.sort();
  foreach (beats[i]) if (i == 0 || beats[i] != beats[i-1]) idle_before(read, beats[i], gap);
endtask

// Output always ready and the input idle for long gaps right after the
// input beats that a data beat needs, so that data beats are timed with no
// later input behind them
task automatic test_idle_latency();
  brd_eq_tb_read read;
  channel_t channel;
  int middle;
  idle_pct = 0;
  stall_pct = 0;
  sink_mode = SINK_READY;
  start_run(0, 0);
  load_mmse();

  // Full sectors, idle after the beats of the last data beat
  send_with_idles("full_last", period_channel(1.0, 0), '{-1}, IDLE_GAP);
  send_with_idles("fast_last", period_channel(1.002, 0), '{-1}, IDLE_GAP);
  send_with_idles("slow_last", period_channel(0.998, 0), '{-1}, IDLE_GAP);

  // Idles in the preamble, after the first data beat, in the middle of the
  // data and before the tlast beat
  send_read("preamble", period_channel(1.0, 0), read);
  idle_before(read, 100, IDLE_GAP);
  idle_before(read, MARK_END_BEATS - 20, IDLE_GAP);
  middle = int'(test_rng.range(1, SECTOR_BEATS - 2));
  send_with_idles("middle", period_channel(1.0, 0), '{0, middle, middle + 1}, IDLE_GAP);
  send_read("before_tlast", period_channel(1.0, 0), read);
  idle_before(read, read.beats - 1, IDLE_GAP);

  // Short reads, idle after the beats of their last two data beats. The
  // last beat is exempt, the one before it is not.
  for (int i = 0; i < 3; i++) begin
    channel = cut_channel(test_rng.range(PROBE_BEATS, PROBE_BEATS + (SMALL ? SECTOR_BEATS / 2 : 600)));
    send_with_idles("short", channel, '{-2, -1}, IDLE_GAP);
  end

  // Marks found near the end of the read: gate 0 puts the mark end in beat
  // MARK_END_BEATS at T = 1, and the cut leaves one to eight beats after it
  for (int extra = 1; extra <= 8; extra++) begin
    channel = cut_channel(MARK_END_BEATS + extra);
    channel.gate = 0;
    send_read("mark_near_end", channel, read);
    idle_before(read, read.beats - 1, IDLE_GAP);
  end
  send_with_idles("last", period_channel(1.0, 0), '{-1}, IDLE_GAP);
  finish_test();
endtask

// Takes output beats until the last beat of the first sector of a read is
// offered, and holds that beat. From here the test drives tready itself,
// between edges, so that it can follow tvalid of the same cycle.
task automatic hold_last_beat(input brd_eq_tb_read read, output brd_eq_tb_sector sector);
  sink_mode = SINK_MANUAL;
  watchdog_paused = 1'b1;
  forever begin
    @(posedge clk);
    #1;
    sector = sector_of(read);
    if (sector != null && started.size() != 0 && started[0] == sector.index &&
        out_beat == sector.out_beats - 1 && m_axis_tvalid === 1'b1)
      break;
    m_axis_tready = 1'b1;
  end
  m_axis_tready = 1'b0;
endtask

// Lets the held last beat go in the cycle after the next edge and starts an
// APB access whose setup cycle is 'delta' cycles after that one (-1 or
// more). offset gives the setup cycle as it was seen, counted from the
// cycle the beat left.
task automatic access_after_output(input brd_eq_tb_sector sector, input int delta, input bit write,
                                   input logic [11:0] address, input logic [31:0] word,
                                   output logic [31:0] rdata, output longint offset);
  logic unused_error;
  @(posedge clk);
  fork
    begin
      repeat (delta < 0 ? 1 : 0) @(posedge clk);
      #1 m_axis_tready = 1'b1;
      @(posedge clk);
      #1 m_axis_tready = 1'b0;
    end
    begin
      repeat (delta > 0 ? delta : 0) @(posedge clk);
      apb_access(write, address, word, 4'hF, rdata, unused_error);
    end
  join
  #1 offset = apb_cycle - 1 - sector.last_out_cycle;
  m_axis_tready = 1'b1;
  sink_mode = SINK_READY;
  watchdog_paused = 1'b0;
endtask

// Releases the held input beat of a read, which is offered in the cycle
// after the next edge, and starts an APB access whose setup cycle is
// 'delta' cycles after that one (-1 or more). offset gives the setup cycle
// as it was seen, counted from the cycle the read's last beat was taken.
task automatic access_after_input(input brd_eq_tb_read read, input int delta, input bit write,
                                  input logic [11:0] address, input logic [31:0] word,
                                  output logic [31:0] rdata, output longint offset);
  logic unused_error;
  @(posedge clk);
  fork
    release_hold(read);
    begin
      repeat (delta + 1) @(posedge clk);
      apb_access(write, address, word, 4'hF, rdata, unused_error);
    end
  join
  wait_input_done(read);
  #1 offset = apb_cycle - 1 - read.last_in_cycle;
endtask

// One read whose counting event meets an APB access at a set distance:
// the last output beat of its sector, or for a read closed at
// READ_BEATS_MAX its closing input beat. The model checks the read data at
// the setup cycle and the counters after a CLEAR. The access is repeated
// with new reads until its read has the outcome given and the access met
// its cycle, and met tells whether one did.
task automatic access_at_count(input string kind_name, input channel_t channel, input bit at_input,
                               input bit tlast, input outcome_t outcome, input int delta,
                               input bit write, input logic [11:0] address,
                               input logic [31:0] word, output bit met);
  brd_eq_tb_read read;
  brd_eq_tb_sector sector;
  logic [31:0] rdata;
  longint offset;
  met = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !met; attempt++) begin
    make_read(kind_name, channel, read, tlast);
    if (at_input) read.hold_beat = read.beats - 1;
    send(read);
    if (at_input) begin
      wait_held(read);
      access_after_input(read, delta, write, address, word, rdata, offset);
    end else begin
      hold_last_beat(read, sector);
      access_after_output(sector, delta, write, address, word, rdata, offset);
    end
    sector = sector_of(read);
    met = offset == delta && sector.kind() == outcome;
    if (write)
      $display("%s %s: write 0x%08h to 0x%03h with its setup %0d cycles after the counted beat",
               kind_name, sector.kind().name(), word, address, offset);
    else
      $display("%s %s: read of 0x%03h with its setup %0d cycles after the counted beat gave 0x%08h",
               kind_name, sector.kind().name(), address, offset, rdata);
    wait_done(write);
  end
  if (!met) $display("%s: no %s at offset %0d", kind_name, outcome.name(), delta);
endtask

// A sync miss leaves the output in the cycle in which the closing input
// beat of a read cut at READ_BEATS_MAX is taken, so both are counted in the
// next cycle, which is the access cycle of a CLEAR. Tells whether the three
// met, retrying with new reads.
function automatic bit counts_met(input brd_eq_tb_sector miss, input brd_eq_tb_read cut);
  return miss.last_out_cycle >= 0 && miss.last_out_cycle == cut.last_in_cycle &&
      clear_cycle == miss.last_out_cycle + 1;
endfunction

task automatic two_counts_at_clear(input channel_t miss_channel, input channel_t closing_channel,
                                   output bit met);
  brd_eq_tb_read miss;
  brd_eq_tb_read cut;
  brd_eq_tb_sector sector;
  logic [31:0] unused_rdata;
  logic unused_error;
  met = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !met; attempt++) begin
    make_read("two_counts_miss", miss_channel, miss);
    make_read("two_counts_cut", closing_channel, cut, 1'b0);
    cut.hold_beat = cut.beats - 1;
    send(miss);
    send(cut);
    hold_last_beat(miss, sector);
    wait_held(cut);
    @(posedge clk);
    fork
      release_hold(cut);
      begin
        @(posedge clk);
        #1 m_axis_tready = 1'b1;
        @(posedge clk);
        #1 m_axis_tready = 1'b0;
      end
      begin
        @(posedge clk);
        apb_access(1'b1, REG_CTRL, CTRL_CLEAR, 4'hF, unused_rdata, unused_error);
      end
    join
    #1 m_axis_tready = 1'b1;
    sink_mode = SINK_READY;
    watchdog_paused = 1'b0;
    met = counts_met(sector, cut);
    $display("miss out in cycle %0d, cut read closed in cycle %0d, CLEAR in cycle %0d",
             sector.last_out_cycle, cut.last_in_cycle, clear_cycle);
    wait_done();
  end
endtask

// Each counter read with its setup from one cycle before to six after the
// beat whose acceptance counts a read, and CLEAR with its access phase in
// the cycle before, the cycle of and the cycle after the count. The sync
// misses are a read with no formed beat, one that ends in its ZPS beats
// and one with no mark whose sector leaves while its input goes on. The
// read that finds its mark near its end also reads the read-back registers
// around its last beat, with a new coefficient set loaded.
task automatic test_counter_timing();
  localparam int KINDS = 6;
  localparam int SHORT_KIND = 3;
  localparam int LENGTH_KIND = 5;
  string names[KINDS];
  outcome_t outcomes[KINDS];
  channel_t channels[KINDS];
  logic [11:0] counters[KINDS];
  logic [11:0] readback[3];
  int coef[];
  int missing;
  bit met;
  bit at_input;
  start_run(0, 0);
  sink_mode = SINK_READY;
  mmse_coefficients(coef);
  load_coefficients(coef);

  names = '{"no_formed_beat", "miss_early", "miss_window", "short", "full", "length_error"};
  outcomes = '{OUTCOME_NO_FORMED_BEAT, OUTCOME_MISS_EARLY_END, OUTCOME_MISS_SYNC_BEATS,
               OUTCOME_SHORT, OUTCOME_FULL, OUTCOME_LENGTH_ERROR};
  counters = '{REG_SYNC_MISS_COUNT, REG_SYNC_MISS_COUNT, REG_SYNC_MISS_COUNT, REG_SHORT_READ_COUNT,
               REG_READ_COUNT, REG_LENGTH_ERROR_COUNT};
  channels[0] = cut_channel(1);
  channels[1] = cut_channel(20);
  channels[2] = cut_channel(PROBE_BEATS + 120);
  channels[2].mark = 0;
  channels[SHORT_KIND] = cut_channel(MARK_END_BEATS + 6);
  channels[SHORT_KIND].gate = 0;
  channels[4] = default_channel();
  channels[LENGTH_KIND] = cut_channel(LENGTH_LIMIT);
  readback = '{REG_FINAL_T, REG_ZPS_PHASE, coef_live_address(MAIN_TAP + 1)};
  missing = 0;
  for (int kind = 0; kind < KINDS; kind++) begin
    at_input = kind == LENGTH_KIND;
    if (at_input) apb_write(REG_READ_BEATS_MAX, 32'(LENGTH_LIMIT));
    for (int delta = -1; delta <= 6; delta++) begin
      access_at_count(names[kind], channels[kind], at_input, !at_input, outcomes[kind], delta,
                      1'b0, counters[kind], '0, met);
      if (!met) missing++;
    end
    for (int delta = -1; delta <= 1; delta++) begin
      access_at_count(names[kind], channels[kind], at_input, !at_input, outcomes[kind], delta,
                      1'b1, REG_CTRL, CTRL_CLEAR, met);
      if (!met) missing++;
    end
    if (kind == SHORT_KIND) begin
      foreach (readback[r]) begin
        for (int delta = -1; delta <= 2; delta++) begin
          coef[MAIN_TAP+1] += delta + 2;
          load_coefficients(coef);
          access_at_count(names[kind], channels[kind], 1'b0, 1'b1, outcomes[kind], delta, 1'b0,
                          readback[r], '0, met);
          if (!met) missing++;
        end
      end
    end
  end
  two_counts_at_clear(channels[0], channels[LENGTH_KIND], met);
  if (!met) missing++;
  if (missing != 0) test_fail($sformatf("%0d accesses missed their cycle or outcome", missing));
  apb_write(REG_READ_BEATS_MAX, 32'(READ_BEATS_RESET));
  finish_test();
endtask

// Sends a read held at its first beat and makes an APB access meet that
// beat at the offset given, as in access_at_first_beat
task automatic held_read_access(input string kind_name, input int offset, input bit write,
                                input logic [11:0] address, input logic [31:0] word);
  brd_eq_tb_read held;
  bit aligned;
  aligned = 1'b0;
  for (int attempt = 0; attempt < ALIGN_TRIES && !aligned; attempt++) begin
    wait_done(1'b0);
    make_read(kind_name, cut_channel(PROBE_BEATS + 40), held);
    held.hold_beat = 0;
    send(held);
    access_at_first_beat(held, offset, write, address, word, aligned);
    $display("%s: %s of 0x%03h with its setup in cycle %0d, first beat in cycle %0d", kind_name,
             write ? "write" : "read", address, apb_cycle - 1, held.first_cycle);
  end
  if (!aligned) test_fail($sformatf("%s: no access met the first beat at offset %0d", kind_name, offset));
endtask

// Requests that meet a first beat. Every register that a read samples is
// written with its access phase in the cycle before the first beat, which
// steers that read, and in the cycle of it, which steers the next one.
// Then COEF_LOAD in the cycle before a first beat, COEF_LOAD in the cycle
// of a first beat while one is pending, a shadow write in the cycle a read
// takes a load, and STATUS read around a first and a last input beat.
task automatic test_first_beat();
  logic [11:0] addresses[$];
  logic [31:0] values[$];
  logic [31:0] old_value;
  logic [31:0] value;
  int coef[];
  bit met;
  channel_t channel;
  logic unused_error;
  start_run(0, 10);
  load_mmse();
  mmse_coefficients(coef);

  addresses = '{REG_FREQ_INIT, REG_LOOP_GAIN, REG_TARGET, REG_ZPS, REG_MODE, REG_SYNC_PATTERN,
                REG_SYNC_CTRL, REG_LMS, REG_READ_BEATS_MAX};
  values = '{32'(1048576 + 1500), loop_gain_word(7, 9, 9, 13),
             target_word(TARGET0_RESET + 1, 2 * TARGET0_RESET - 2, TARGET0_RESET),
             zps_word(6, 4, 10), mode_word(30, 40), WRITTEN_MARK ^ 32'hFFFF_0000,
             sync_ctrl_word(30, SYNC_THRESH_PER_TARGET0 * TARGET0_RESET * 30 / 32),
             lms_word(1'b1, 8), 32'(PROBE_BEATS)};
  foreach (addresses[i]) begin
    for (int offset_cycles = 1; offset_cycles <= 2; offset_cycles++) begin
      wait_done(1'b0);
      old_value = model_register(addresses[i]);
      held_read_access($sformatf("register_%0d", offset_cycles), offset_cycles, 1'b1, addresses[i],
                       values[i]);
      send_channel("next", cut_channel(PROBE_BEATS + 40));
      wait_queue_started();
      apb_write(addresses[i], old_value);
    end
  end

  // COEF_LOAD one cycle before a first beat, which takes it
  coef[MAIN_TAP+1] += 4;
  for (int i = 0; i < CFG_N_TAPS; i++) apb_write(coef_address(i), 32'(coef[i]) & 32'h3FF);
  held_read_access("load_before", 2, 1'b1, REG_CTRL, CTRL_COEF_LOAD);
  apb_read(REG_STATUS, value);
  send_channel("after_load", cut_channel(PROBE_BEATS + 40));

  // A pending load goes to the read, and a second COEF_LOAD in the cycle of
  // its first beat to the next one, with the shadow written in between
  wait_done(1'b0);
  coef[MAIN_TAP+2] -= 3;
  load_coefficients(coef);
  held_read_access("pending_load", 1, 1'b1, REG_CTRL, CTRL_COEF_LOAD);
  coef[MAIN_TAP-2] += 3;
  for (int i = 0; i < CFG_N_TAPS; i++) apb_write(coef_address(i), 32'(coef[i]) & 32'h3FF);
  send_channel("second_load", cut_channel(PROBE_BEATS + 40));

  // A shadow write in the cycle a read takes a load reaches only the next
  // load
  wait_done(1'b0);
  coef[MAIN_TAP+1] -= 5;
  load_coefficients(coef);
  held_read_access("shadow_write", 1, 1'b1, coef_address(MAIN_TAP + 1),
                   32'(coef[MAIN_TAP+1] + 7) & 32'h3FF);
  apb_write(REG_CTRL, CTRL_COEF_LOAD);
  send_channel("shadow_load", cut_channel(PROBE_BEATS + 40));

  // STATUS with its setup in the cycle after a COEF_LOAD, around a first
  // beat that takes a load, and around the last input beat of a read
  wait_done(1'b0);
  @(posedge clk);
  apb_access(1'b1, REG_CTRL, CTRL_COEF_LOAD, 4'hF, value, unused_error);
  apb_access(1'b0, REG_STATUS, '0, 4'h0, value, unused_error);
  if (value[0] !== 1'b1) test_fail("COEF_LOAD not pending in the cycle after its access");
  send_channel("takes_load", cut_channel(PROBE_BEATS + 40));
  for (int offset_cycles = -1; offset_cycles <= 1; offset_cycles++) begin
    wait_done(1'b0);
    apb_write(REG_CTRL, CTRL_COEF_LOAD);
    held_read_access("status_first", offset_cycles, 1'b0, REG_STATUS, '0);
  end
  channel = cut_channel(MARK_END_BEATS + 6);
  channel.gate = 0;
  for (int delta = -1; delta <= 1; delta++) begin
    access_at_count("status_last", channel, 1'b1, 1'b1, OUTCOME_SHORT, delta, 1'b0, REG_STATUS, '0,
                    met);
    if (!met) test_fail($sformatf("no STATUS read %0d cycles after the last input beat", delta));
  end
  finish_test();
endtask

task automatic run_test();
  case (test_name)
    "random": test_random();
    "events": test_events();
    "phases": test_phases();
    "decision_state": test_decision_state();
    "offsets": test_offsets();
    "mark_offsets": test_mark_positions(1'b0);
    "end_after_mark": test_mark_positions(1'b1);
    "back_to_back": test_back_to_back();
    "coef_load": test_coef_load();
    "regs_mid_read": test_regs_mid_read();
    "lms": test_lms();
    "regs": test_regs();
    "counters": test_counters();
    "reset_mid": test_reset_mid();
    "perf": test_perf();
    "idle_latency": test_idle_latency();
    "counter_timing": test_counter_timing();
    "first_beat": test_first_beat();
    default: test_fail($sformatf("unknown test %s", test_name));
  endcase
endtask
