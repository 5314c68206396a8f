// Unit testbench of brd_eq_core against the equalization rules, computed here
module brd_eq_core_tb;
  import brd_eq_pkg::*;
  import brd_eq_tb_cfg_pkg::*;

  // Bench arithmetic runs in int and longint and reads narrow fields through
  // them, so widened operands and partly used values are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int ADC_W = CFG_ADC_W;
  localparam int OUT_W = CFG_OUT_W;
  localparam int N_TAPS = CFG_N_TAPS;
  // Sectors are capped at 128 bits so that reads stay short and every mode
  // is reached many times in one run
  localparam int N_BITS = (CFG_N_BITS < 128) ? CFG_N_BITS : 128;
  localparam int X_W = ADC_W + 3;
  localparam int MAIN_TAP = (N_TAPS - 1) / 2;
  // Reset coefficients, the 14-tap MMSE set centred on entry 6
  localparam int RESET_COEF[14] = '{-4, -6, -1, 2, -112, 71, 364, 72, -112, 3, -2, -7, 0, -5};
  localparam int FIR_SHIFT = COEF_FRAC + 2 + ADC_W - OUT_W;
  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int MARK_DELAY_MAX = 8;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam longint ACC_LIMIT = longint'(1) << (ACC_W - 1);

  // One read as the bench drives it, with the values the rules give
  class read_c;
    int index;
    int slot;
    int beats;
    int acq_start;
    int sync_start;
    int sync_beats;
    bit found;
    int mark_beat;
    int mark_offset;
    brd_eq_params_t params;
    logic [N_TAPS-1:0][COEF_W-1:0] load;
    int first_global;
    int x[];
    int y[];
    int bits[];
    int coef_used[][N_TAPS];
    int errors_seen;
  endclass

  typedef struct {
    int read;
    int beat;
    bit end_token;
    int y[SAMPLES_PER_BEAT];
  } beat_expect_t;

  typedef struct {
    int slot;
    int beat;
    longint error;
    int read;
  } error_expect_t;

  typedef struct {
    int global_beat;
    longint gradient[N_TAPS];
    int mu;
  } update_t;

  // Ports
  logic clk;
  logic rst_n;
  brd_eq_params_t [READ_SLOTS-1:0] in_units_params;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef;
  logic interp_fir_valid;
  brd_eq_beat_t interp_fir_beat;
  logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] interp_fir_x;
  logic fir_units_valid;
  brd_eq_beat_t fir_units_beat;
  logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] fir_units_y;
  logic sync_units_valid;
  brd_eq_mark_t sync_units_mark;
  logic ted_nco_valid;
  logic [READ_ID_W-1:0] ted_nco_read;
  logic [BEAT_W-1:0] ted_nco_beat;
  logic signed [TE_W-1:0] ted_nco_error;
  logic [N_TAPS-1:0][COEF_W-1:0] fir_out_coef;
  logic lms_nco_resolved;

  brd_eq_core #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(N_BITS)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_units_params   (in_units_params),
      .in_units_load_coef(in_units_load_coef),
      .interp_fir_valid  (interp_fir_valid),
      .interp_fir_beat   (interp_fir_beat),
      .interp_fir_x      (interp_fir_x),
      .fir_units_valid   (fir_units_valid),
      .fir_units_beat    (fir_units_beat),
      .fir_units_y       (fir_units_y),
      .fir_out_coef      (fir_out_coef),
      .sync_units_valid  (sync_units_valid),
      .sync_units_mark   (sync_units_mark),
      .ted_nco_valid     (ted_nco_valid),
      .ted_nco_read      (ted_nco_read),
      .ted_nco_beat      (ted_nco_beat),
      .ted_nco_error     (ted_nco_error),
      .lms_nco_resolved  (lms_nco_resolved)
  );

  // Bench state
  int seed;
  int failures;
  longint cycle;
  int reads_total;
  int front_latency;
  int idle_percent;
  int stall_percent;
  int reset_read;
  int load_percent;
  int edge_percent;
  read_c reads[$];
  read_c slot_read[READ_SLOTS];
  beat_expect_t beat_expect[$];
  error_expect_t error_expect[$];
  longint resolved_cycle[int];
  longint enter_cycle[int];
  int resolved_count;
  int global_count;
  int errors_checked;
  int beats_checked;
  int updates_applied;
  int loads_taken;
  int decisions_checked;
  int data_beats;
  int regular_beats;
  int pair_refused;
  int taps_clamped;
  int latency_fir_max;
  int latency_error_max;
  int latency_resolved_max;
  longint mark_due[$];
  brd_eq_mark_t mark_pending[$];

  // Reference state of the adaptation
  longint acc[N_TAPS];
  update_t pending[$];
  int last_load_global;
  bit carry_load;
  logic [N_TAPS-1:0][COEF_W-1:0] carry_coef;

  function automatic void fail(input string message);
    failures++;
    if (failures <= REPORT_LIMIT) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic int saturate(input longint value, input int width);
    longint top;
    top = (longint'(1) << (width - 1)) - 1;
    if (value > top) return int'(top);
    if (value < -top - 1) return int'(-top - 1);
    return int'(value);
  endfunction

  function automatic int sign_of(input longint value);
    return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
  endfunction

  function automatic int nrz(input int bit_value);
    return 2 * bit_value - 1;
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int coef_of(input int tap);
    return int'(acc[tap] >>> LMS_FRAC);
  endfunction

  // Reference FIR, rounding and saturation
  function automatic void reference_beat(input read_c read, input int beat);
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      int k;
      longint sum;
      k = SAMPLES_PER_BEAT * beat + sample;
      sum = 0;
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (k - tap >= 0) sum += longint'(read.coef_used[beat][tap]) * read.x[k-tap];
      end
      read.y[k] = saturate((sum + (longint'(1) << (FIR_SHIFT - 1))) >>> FIR_SHIFT, OUT_W);
    end
  endfunction

  // Target value of bits k, k - 1 and k - 2
  function automatic int ideal(input read_c read, input int b0, input int b1, input int b2);
    return read.params.target0 * nrz(b0) + read.params.target1 * nrz(b1) +
        read.params.target2 * nrz(b2);
  endfunction

  // FDTS/DF by search over the eight paths
  function automatic void decide_up_to(input read_c read, input int last_k);
    int k_end;
    k_end = SAMPLES_PER_BEAT * read.mark_beat + read.mark_offset;
    for (int k = k_end + 1; k <= last_k; k++) begin
      longint best[2];
      best[0] = -1;
      best[1] = -1;
      if (read.bits[k] >= 0) continue;
      for (int path = 0; path < 8; path++) begin
        int b0;
        int b1;
        int b2;
        longint e0;
        longint e1;
        longint e2;
        longint metric;
        b0 = (path >> 2) & 1;
        b1 = (path >> 1) & 1;
        b2 = path & 1;
        e0 = read.y[k] - ideal(read, b0, read.bits[k-1], read.bits[k-2]);
        e1 = read.y[k+1] - ideal(read, b1, b0, read.bits[k-1]);
        e2 = read.y[k+2] - ideal(read, b2, b1, b0);
        metric = e0 * e0 + e1 * e1 + e2 * e2;
        if (best[b0] < 0 || metric < best[b0]) best[b0] = metric;
      end
      read.bits[k] = (best[1] < best[0]) ? 1 : 0;
    end
  endfunction

  // Timing error of beat m and its update, once beat m + 1 is known or not
  function automatic void finish_beat(input read_c read, input int beat, input bit has_next);
    int k_end;
    int last_beat;
    bit data;
    bit preamble;
    longint error;
    int d[SAMPLES_PER_BEAT+1];
    k_end = SAMPLES_PER_BEAT * read.mark_beat + read.mark_offset;
    last_beat = read.mark_beat + SECTOR_BEATS;
    data = read.found && beat > read.mark_beat && beat <= last_beat;
    preamble = !(read.found && beat > read.mark_beat) &&
        beat >= read.acq_start && beat < read.sync_start + read.sync_beats;
    error = 0;
    if (data && has_next) begin
      decide_up_to(read, SAMPLES_PER_BEAT * beat + SAMPLES_PER_BEAT - 1);
      for (int index = 0; index <= SAMPLES_PER_BEAT; index++) begin
        int k;
        k = SAMPLES_PER_BEAT * beat + index - 1;
        d[index] = ideal(read, read.bits[k], read.bits[k-1], read.bits[k-2]);
      end
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        int k;
        int previous_y;
        k = SAMPLES_PER_BEAT * beat + sample;
        previous_y = (k > 0) ? read.y[k-1] : 0;
        error += longint'(previous_y) * d[sample+1] - longint'(read.y[k]) * d[sample];
      end
      data_beats++;
      // Update
      if (read.params.lms_en && SAMPLES_PER_BEAT * beat + 7 <= k_end + N_BITS) begin
        update_t update;
        update.global_beat = read.first_global + beat;
        update.mu = read.params.lms_mu;
        for (int tap = 0; tap < N_TAPS; tap++) begin
          update.gradient[tap] = 0;
          for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
            int k;
            k = SAMPLES_PER_BEAT * beat + sample;
            if (k - tap >= 0) begin
              update.gradient[tap] += sign_of(read.y[k] - d[sample+1]) * read.x[k-tap];
            end
          end
        end
        if (update.global_beat >= last_load_global) pending.push_back(update);
      end
    end else if (preamble) begin
      bit regular;
      int level[SAMPLES_PER_BEAT+2];
      for (int index = 0; index < SAMPLES_PER_BEAT + 2; index++) begin
        int k;
        k = SAMPLES_PER_BEAT * beat + index - 2;
        level[index] = (k < 0 || read.y[k] >= 0) ? 1 : -1;
      end
      regular = 1;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        if (level[sample+2] == level[sample]) regular = 0;
      end
      if (regular) begin
        regular_beats++;
        for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
          int k;
          int previous_y;
          k = SAMPLES_PER_BEAT * beat + sample;
          previous_y = (k > 0) ? read.y[k-1] : 0;
          error += longint'(previous_y) * read.params.target1 * level[sample+2] -
              longint'(read.y[k]) * read.params.target1 * level[sample+1];
        end
      end
    end
    error_expect.push_back('{slot: read.slot, beat: beat, error: error, read: read.index});
  endfunction

  // Updates of beats up to g - D_L, in order
  function automatic void apply_updates(input int global_beat);
    while (pending.size() > 0 && pending[0].global_beat <= global_beat - D_L) begin
      update_t update;
      longint common;
      longint left;
      longint right;
      update = pending.pop_front();
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (tap >= MAIN_TAP - 1 && tap <= MAIN_TAP + 1) continue;
        acc[tap] -= (update.gradient[tap] * 16) >>> update.mu;
        if (acc[tap] > ACC_LIMIT - 1 || acc[tap] < -ACC_LIMIT) taps_clamped++;
        if (acc[tap] > ACC_LIMIT - 1) acc[tap] = ACC_LIMIT - 1;
        if (acc[tap] < -ACC_LIMIT) acc[tap] = -ACC_LIMIT;
      end
      common = (update.gradient[MAIN_TAP-1] + update.gradient[MAIN_TAP+1]) >>> 1;
      left = acc[MAIN_TAP-1] - ((common * 16) >>> update.mu);
      right = acc[MAIN_TAP+1] - ((common * 16) >>> update.mu);
      if (left >= -ACC_LIMIT && left < ACC_LIMIT && right >= -ACC_LIMIT && right < ACC_LIMIT) begin
        acc[MAIN_TAP-1] = left;
        acc[MAIN_TAP+1] = right;
      end else begin
        pair_refused++;
      end
      updates_applied++;
    end
  endfunction

  // Read plans
  function automatic read_c plan_read(input int index);
    read_c read;
    int kind;
    bit edge_load;
    read = new();
    read.index = index;
    read.slot = index % READ_SLOTS;
    kind = random_range(0, 19);
    read.acq_start = random_range(2, 6);
    read.sync_start = read.acq_start + random_range(0, 5);
    read.sync_beats = random_range(1, 8);
    if (kind == 0) read.beats = 0;
    else if (kind <= 2) read.beats = random_range(1, read.sync_start + 3);
    else read.beats = random_range(read.sync_start + 2, read.sync_start + SECTOR_BEATS + 24);
    read.found = 0;
    if (read.beats > read.sync_start && random_range(0, 9) < 8) begin
      int last_sync;
      last_sync = read.sync_start + read.sync_beats - 1;
      if (last_sync > read.beats - 1) last_sync = read.beats - 1;
      read.found = 1;
      read.mark_beat = random_range(read.sync_start, last_sync);
      read.mark_offset = random_range(0, 7);
    end
    read.params = '0;
    read.params.tag = 16'(index);
    if (random_range(0, 3) == 0) begin
      read.params.target0 = 8'(random_range(-128, 127));
      read.params.target1 = 8'(random_range(-128, 127));
      read.params.target2 = 8'(random_range(-128, 127));
    end else begin
      read.params.target0 = 8'(5 << (OUT_W - 6));
      read.params.target1 = 8'(10 << (OUT_W - 6));
      read.params.target2 = 8'(5 << (OUT_W - 6));
    end
    read.params.sync_pattern = $urandom;
    read.params.sm_len = 6'(random_range(SM_LEN_MIN, SM_LEN_MAX));
    read.params.lms_en = random_range(0, 5) != 0;
    read.params.lms_mu = MU_W'(random_range(0, 15));
    read.params.coef_load = random_range(0, 99) < load_percent;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      if (random_range(0, 9) == 0) begin
        read.load[tap] = COEF_W'(random_range(-(1 << (COEF_W - 1)), (1 << (COEF_W - 1)) - 1));
      end else if (tap == MAIN_TAP) begin
        read.load[tap] = COEF_W'(random_range(192, 320));
      end else begin
        read.load[tap] = COEF_W'(random_range(-64, 64));
      end
    end
    // Now and then a load puts a tap and a neighbour of MAIN_TAP at the edge
    // of their range, with large steps, so that clamps and the refused
    // common update are reached
    edge_load = read.params.coef_load && random_range(0, 99) < edge_percent;
    if (edge_load) begin
      int edge_tap;
      edge_tap = random_range(0, 1) ? MAIN_TAP - 1 : MAIN_TAP + 1;
      read.load[edge_tap] = random_range(0, 1) ? COEF_W'((1 << (COEF_W - 1)) - 1) :
          COEF_W'(1 << (COEF_W - 1));
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (tap < MAIN_TAP - 1 || tap > MAIN_TAP + 1) begin
          if (random_range(0, 1) == 0) begin
            read.load[tap] = random_range(0, 1) ? COEF_W'((1 << (COEF_W - 1)) - 1) :
                COEF_W'(1 << (COEF_W - 1));
          end
        end
      end
      read.params.lms_mu = MU_W'(random_range(0, 2));
    end

    // Samples: the 1100 preamble up to the mark, random bits after it, on
    // the target channel with noise and now and then a full-scale spike. A
    // read with an edge load takes samples of the whole range instead, whose
    // gradients push outwards as often as inwards.
    read.x = new[SAMPLES_PER_BEAT * read.beats];
    read.y = new[SAMPLES_PER_BEAT * read.beats];
    read.bits = new[SAMPLES_PER_BEAT * read.beats + 2];
    read.coef_used = new[read.beats];
    begin
      int written[$];
      int phase;
      int noise;
      int end_k;
      phase = random_range(0, 3);
      noise = random_range(0, 40);
      end_k = read.found ? SAMPLES_PER_BEAT * read.mark_beat + read.mark_offset :
          SAMPLES_PER_BEAT * read.beats;
      for (int k = 0; k < SAMPLES_PER_BEAT * read.beats + 2; k++) begin
        written.push_back((k <= end_k) ? (((k + phase) % 4) < 2) : random_range(0, 1));
      end
      for (int k = 0; k < SAMPLES_PER_BEAT * read.beats; k++) begin
        int value;
        value = 2 * (20 * nrz(written[k]) +
            40 * ((k >= 1) ? nrz(written[k-1]) : -1) + 20 * ((k >= 2) ? nrz(written[k-2]) : -1));
        value = value * (1 << ADC_W) / 128 + random_range(-noise, noise);
        if (random_range(0, 199) == 0) value = random_range(0, 1) ? 4096 : -4096;
        if (edge_load) value = random_range(-(1 << (X_W - 1)), (1 << (X_W - 1)) - 1);
        read.x[k] = saturate(value, X_W);
      end
      for (int k = 0; k < SAMPLES_PER_BEAT * read.beats + 2; k++) begin
        read.bits[k] = -1;
      end
      if (read.found) begin
        for (int back = 0; back < 3; back++) begin
          int k;
          k = end_k - back;
          if (k >= 0) read.bits[k] = read.params.sync_pattern[read.params.sm_len-1-back];
        end
      end
    end
    return read;
  endfunction

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: the run did not finish");
      finish_run();
    end
  end

  // Latencies count only beats whose next beat entered in the next cycle
  function automatic bit followed_at_once(input int global_beat);
    return enter_cycle.exists(global_beat + 1) &&
        enter_cycle[global_beat+1] == enter_cycle[global_beat] + 1;
  endfunction

  // Resolutions of the LMS, one a formed beat in global order
  always @(posedge clk) begin
    if (rst_n && lms_nco_resolved) begin
      resolved_cycle[resolved_count] = cycle;
      if (followed_at_once(resolved_count)) begin
        int latency;
        latency = int'(cycle - enter_cycle[resolved_count]);
        if (latency > latency_resolved_max) latency_resolved_max = latency;
      end
      resolved_count++;
    end
  end

  // FIR output, and the mark a few cycles after beat m_f
  always @(posedge clk) begin
    if (rst_n && fir_units_valid) begin
      beat_expect_t expected;
      if (beat_expect.size() == 0) begin
        fail("FIR output without a beat in flight");
      end else begin
        read_c read;
        expected = beat_expect.pop_front();
        read = reads[expected.read];
        if (fir_units_beat.end_token != expected.end_token ||
            fir_units_beat.read != READ_ID_W'(read.slot) ||
            (!expected.end_token && fir_units_beat.beat != BEAT_W'(expected.beat))) begin
          fail($sformatf("FIR output of read %0d beat %0d out of order", expected.read,
                         expected.beat));
        end else if (!expected.end_token) begin
          for (int tap = 0; tap < N_TAPS; tap++) begin
            if ($signed(fir_out_coef[tap]) != read.coef_used[expected.beat][tap]) begin
              fail($sformatf("read %0d beat %0d used tap %0d = %0d, the rules give %0d",
                             expected.read, expected.beat, tap,
                             $signed(fir_out_coef[tap]),
                             read.coef_used[expected.beat][tap]));
            end
          end
          for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
            if ($signed(fir_units_y[sample]) != expected.y[sample]) begin
              fail($sformatf("read %0d beat %0d y(%0d) = %0d, the rules give %0d", expected.read,
                             expected.beat, sample, $signed(fir_units_y[sample]),
                             expected.y[sample]));
            end
          end
          beats_checked++;
          if (read.found && expected.beat == read.mark_beat) begin
            brd_eq_mark_t mark;
            mark.read = READ_ID_W'(read.slot);
            mark.found = 1'b1;
            mark.beat = BEAT_W'(read.mark_beat);
            mark.offset = 3'(read.mark_offset);
            mark_pending.push_back(mark);
            mark_due.push_back(cycle + random_range(1, MARK_DELAY_MAX));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_units_valid <= 1'b0;
    end else if (mark_due.size() > 0 && mark_due[0] <= cycle + 1) begin
      sync_units_valid <= 1'b1;
      sync_units_mark <= mark_pending.pop_front();
      void'(mark_due.pop_front());
    end else begin
      sync_units_valid <= 1'b0;
    end
  end

  // Decisions of DATA beats against the search over the eight paths
  always @(posedge clk) begin
    if (rst_n && u_core.u_ted.valid_s5 && u_core.u_ted.data_s5) begin
      read_c read;
      int beat;
      read = slot_read[u_core.u_ted.item_s5.read];
      beat = u_core.u_ted.item_s5.beat;
      for (int position = -3; position < SAMPLES_PER_BEAT; position++) begin
        int k;
        k = SAMPLES_PER_BEAT * beat + position;
        if (read.bits[k] >= 0) begin
          decisions_checked++;
          if (u_core.u_ted.bits_s5[position+3] != read.bits[k][0]) begin
            fail($sformatf("read %0d bit %0d decided %0d, the search gives %0d", read.index, k,
                           u_core.u_ted.bits_s5[position+3], read.bits[k]));
          end
        end
      end
    end
  end

  // Timing errors in beat order
  always @(posedge clk) begin
    if (rst_n && ted_nco_valid) begin
      if (error_expect.size() == 0) begin
        fail("timing error without a beat in flight");
      end else begin
        error_expect_t expected;
        read_c read;
        expected = error_expect.pop_front();
        read = reads[expected.read];
        if (ted_nco_read != READ_ID_W'(expected.slot) || ted_nco_beat != BEAT_W'(expected.beat)) begin
          fail($sformatf("timing error of slot %0d beat %0d where read %0d beat %0d was due",
                         ted_nco_read, ted_nco_beat, expected.read, expected.beat));
        end else if (ted_nco_error != TE_W'(expected.error)) begin
          fail($sformatf("read %0d beat %0d timing error %0d, the rules give %0d", expected.read,
                         expected.beat, ted_nco_error, expected.error));
        end
        read.errors_seen++;
        errors_checked++;
        if (followed_at_once(read.first_global + expected.beat)) begin
          int latency;
          latency = int'(cycle - enter_cycle[read.first_global+expected.beat]);
          if (latency > latency_error_max) latency_error_max = latency;
        end
      end
    end
  end

  // Driver
  task automatic idle();
    interp_fir_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic issue_beat(input read_c read, input int beat);
    int global_beat;
    global_beat = global_count;
    // The NCO waits for the update of beat g - D_L, and the front takes
    // front_latency cycles from its issue to the FIR
    while (global_beat >= D_L && (!resolved_cycle.exists(global_beat - D_L) ||
                                  resolved_cycle[global_beat-D_L] + front_latency > cycle + 1)) begin
      idle();
    end
    while (random_range(0, 99) < idle_percent) idle();
    if (random_range(0, 999) < stall_percent) repeat (random_range(10, 40)) idle();

    if (beat == 0) begin
      read.first_global = global_beat;
      if (read.params.coef_load || carry_load) begin
        logic [N_TAPS-1:0][COEF_W-1:0] source;
        source = read.params.coef_load ? read.load : carry_coef;
        for (int tap = 0; tap < N_TAPS; tap++) begin
          acc[tap] = longint'($signed(source[tap])) <<< LMS_FRAC;
        end
        pending.delete();
        last_load_global = global_beat;
        carry_load = 0;
        loads_taken++;
      end
    end
    apply_updates(global_beat);
    for (int tap = 0; tap < N_TAPS; tap++) begin
      read.coef_used[beat][tap] = coef_of(tap);
    end
    reference_beat(read, beat);

    interp_fir_valid <= 1'b1;
    interp_fir_beat <= '0;
    interp_fir_beat.read <= READ_ID_W'(read.slot);
    interp_fir_beat.beat <= BEAT_W'(beat);
    interp_fir_beat.global_beat <= GLOBAL_W'(global_beat);
    interp_fir_beat.first <= beat == 0;
    interp_fir_beat.acq <= beat >= read.acq_start && beat < read.sync_start;
    interp_fir_beat.sync_window <= beat >= read.sync_start &&
        beat < read.sync_start + read.sync_beats;
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
      interp_fir_x[sample] <= X_W'(read.x[SAMPLES_PER_BEAT*beat+sample]);
    end
    begin
      beat_expect_t expected;
      expected.read = read.index;
      expected.beat = beat;
      expected.end_token = 0;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
        expected.y[sample] = read.y[SAMPLES_PER_BEAT*beat+sample];
      end
      beat_expect.push_back(expected);
    end
    enter_cycle[global_beat] = cycle + 1;
    global_count++;
    if (beat > 0) finish_beat(read, beat - 1, 1'b1);
    @(posedge clk);
  endtask

  task automatic issue_end(input read_c read);
    while (random_range(0, 99) < idle_percent) idle();
    if (read.beats == 0 && read.params.coef_load) begin
      carry_load = 1;
      carry_coef = read.load;
    end
    interp_fir_valid <= 1'b1;
    interp_fir_beat <= '0;
    interp_fir_beat.end_token <= 1'b1;
    interp_fir_beat.read <= READ_ID_W'(read.slot);
    interp_fir_beat.beat <= BEAT_W'(read.beats);
    interp_fir_beat.global_beat <= GLOBAL_W'(global_count);
    interp_fir_beat.first <= read.beats == 0;
    beat_expect.push_back('{read: read.index, beat: read.beats, end_token: 1, y: '{default: 0}});
    if (read.beats > 0) finish_beat(read, read.beats - 1, 1'b0);
    @(posedge clk);
  endtask

  // Reset with beats in flight, after which the beat stream starts again at
  // g = 0 with the reset coefficients
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    interp_fir_valid <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    beat_expect.delete();
    error_expect.delete();
    mark_due.delete();
    mark_pending.delete();
    pending.delete();
    resolved_cycle.delete();
    enter_cycle.delete();
    resolved_count = 0;
    global_count = 0;
    last_load_global = 0;
    carry_load = 0;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      acc[tap] = longint'(RESET_COEF[tap+6-MAIN_TAP]) << LMS_FRAC;
    end
    for (int slot = 0; slot < READ_SLOTS; slot++) slot_read[slot] = null;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic bit read_done(input read_c read);
    return read.errors_seen == read.beats;
  endfunction

  task automatic run_reads();
    for (int index = 0; index < reads_total; index++) begin
      read_c read;
      read = plan_read(index);
      reads.push_back(read);
      // A slot is used again only once its last read has left the core
      if (slot_read[read.slot] != null) begin
        while (!read_done(slot_read[read.slot])) idle();
        repeat (4) idle();
      end
      slot_read[read.slot] = read;
      in_units_params[read.slot] <= read.params;
      in_units_load_coef[read.slot] <= read.load;
      idle();
      if (index == reset_read) begin
        for (int beat = 0; beat < read.beats / 2; beat++) issue_beat(read, beat);
        repeat (random_range(0, 12)) idle();
        reset_in_traffic();
        continue;
      end
      for (int beat = 0; beat < read.beats; beat++) issue_beat(read, beat);
      issue_end(read);
    end
    interp_fir_valid <= 1'b0;
    while (error_expect.size() > 0 || beat_expect.size() > 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic finish_run();
    if (beat_expect.size() != 0 || error_expect.size() != 0) begin
      fail($sformatf("%0d beats and %0d errors still due", beat_expect.size(),
                     error_expect.size()));
    end
    if (resolved_count != global_count) begin
      fail($sformatf("%0d resolutions for %0d formed beats", resolved_count, global_count));
    end
    $display("%0d reads, %0d beats with their coefficient sets and %0d errors checked, %0d updates, %0d loads",
             reads_total, beats_checked, errors_checked, updates_applied, loads_taken);
    $display("%0d DATA beats with a timing error, %0d regular preamble beats, %0d decisions checked",
             data_beats, regular_beats, decisions_checked);
    $display("%0d clamped taps and %0d refused common updates", taps_clamped, pair_refused);
    $display("LATENCY interp_fir_valid to ted_nco_valid %0d, to lms_nco_resolved %0d",
             latency_error_max, latency_resolved_max);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("READS=%d", reads_total)) reads_total = 60;
    if (!$value$plusargs("FRONT=%d", front_latency)) front_latency = 7;
    if (!$value$plusargs("IDLE=%d", idle_percent)) idle_percent = 20;
    if (!$value$plusargs("STALL=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("RESET_READ=%d", reset_read)) reset_read = -1;
    if (!$value$plusargs("LOAD=%d", load_percent)) load_percent = 20;
    if (!$value$plusargs("EDGE=%d", edge_percent)) edge_percent = 33;
    void'($urandom(seed));
    cycle = 0;
    failures = 0;
    last_load_global = 0;
    carry_load = 0;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      acc[tap] = longint'(RESET_COEF[tap+6-MAIN_TAP]) << LMS_FRAC;
    end
    rst_n = 1'b0;
    interp_fir_valid = 1'b0;
    interp_fir_beat = '0;
    interp_fir_x = '0;
    in_units_params = '0;
    in_units_load_coef = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_reads();
    finish_run();
  end

endmodule
