// Unit testbench of the equalizer front (brd_eq_in, brd_eq_nco, brd_eq_interp)
module brd_eq_nco_tb;
  import brd_eq_pkg::*;
  import brd_eq_interp_pkg::*;
  import brd_eq_tb_cfg_pkg::*;

  // Bench arithmetic runs in int and longint and reads narrow fields through
  // them, so widened operands and partly used values are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */
  // Monitors keep their bookkeeping in blocking assignments
  /* verilator lint_off BLKSEQ */

  localparam int ADC_W = CFG_ADC_W;
  localparam int N_TAPS = CFG_N_TAPS;
  localparam int INTERP_TAPS = CFG_INTERP_TAPS;
  localparam int X_W = ADC_W + 3;
  localparam int SPAN = INTERP_TAPS / 2 - 1;
  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int ZPS_LATENCY = 24;
  localparam int RELEASE_LATENCY = 30;
  localparam int MODEL_BEATS_MAX = 6000;
  // Beats of a read of the default format: a preamble of 1,024 bits, the
  // mark, the sector and a tail of 64 bits
  localparam int THROUGHPUT_READ_BEATS = (1024 + 32 + CFG_N_BITS + 64) / SAMPLES_PER_BEAT;
  localparam int THROUGHPUT_READS = 5;
  localparam longint FREQ_MIN = longint'((1 << P_FRAC) - (1 << (P_FRAC - 4))) << (I_FRAC - P_FRAC);
  localparam longint FREQ_MAX = longint'((1 << P_FRAC) + (1 << (P_FRAC - 4))) << (I_FRAC - P_FRAC);

  // One read as the bench drives it
  typedef struct {
    brd_eq_params_t params;
    int beats;
    logic closed_by_limit;
    logic load;
    logic [N_TAPS-1:0][COEF_W-1:0] shadow;
    longint jump_freq;
    longint jump_phase;
    int te_scale;
    logic [ADC_W-1:0] samples[];
  } read_t;

  // One expected record at the interpolator output
  typedef struct {
    logic end_token;
    int beat;
    logic first;
    logic length_error;
    int period;
    logic zps_a;
    logic zps_b;
    logic acq;
    logic sync_window;
    int x[SAMPLES_PER_BEAT];
    int last_input_beat;
  } expect_t;

  // A delayed feedback item
  typedef struct {
    longint due;
    int read;
    int beat;
    int error;
  } feedback_t;

  // Ports
  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [SAMPLES_PER_BEAT*ADC_W-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic [TAG_W-1:0] s_axis_tuser;
  brd_eq_params_t regs_in_params;
  logic regs_in_load_pending;
  logic [N_TAPS-1:0][COEF_W-1:0] regs_in_shadow;
  logic in_regs_load_taken;
  logic in_regs_read_open;
  logic in_regs_length_error;
  brd_eq_params_t [READ_SLOTS-1:0] in_units_params;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef;
  logic out_in_release;
  logic [READ_ID_W-1:0] out_in_release_read;
  logic in_nco_valid;
  logic nco_in_ready;
  logic [SAMPLES_PER_BEAT-1:0][ADC_W-1:0] in_nco_samples;
  brd_eq_in_ctrl_t in_nco_ctrl;
  logic ted_nco_valid;
  logic [READ_ID_W-1:0] ted_nco_read;
  logic [BEAT_W-1:0] ted_nco_beat;
  logic signed [TE_W-1:0] ted_nco_error;
  logic zps_nco_valid;
  logic [READ_ID_W-1:0] zps_nco_read;
  logic signed [FREQ_W-1:0] zps_nco_freq;
  logic signed [PERIOD_W-1:0] zps_nco_phase;
  logic lms_nco_resolved;
  logic out_nco_ready;
  logic nco_out_issue;
  logic nco_interp_valid;
  brd_eq_beat_t nco_interp_beat;
  logic [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0] nco_interp_taps;
  logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] nco_interp_phase;
  logic interp_fir_valid;
  brd_eq_beat_t interp_fir_beat;
  logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] interp_fir_x;

  brd_eq_in #(
      .ADC_W (ADC_W),
      .N_TAPS(N_TAPS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tlast        (s_axis_tlast),
      .s_axis_tuser        (s_axis_tuser),
      .regs_in_params      (regs_in_params),
      .regs_in_load_pending(regs_in_load_pending),
      .regs_in_shadow      (regs_in_shadow),
      .in_regs_load_taken  (in_regs_load_taken),
      .in_regs_read_open   (in_regs_read_open),
      .in_regs_length_error(in_regs_length_error),
      .in_units_params     (in_units_params),
      .in_units_load_coef  (in_units_load_coef),
      .out_in_release      (out_in_release),
      .out_in_release_read (out_in_release_read),
      .in_nco_valid        (in_nco_valid),
      .nco_in_ready        (nco_in_ready),
      .in_nco_samples      (in_nco_samples),
      .in_nco_ctrl         (in_nco_ctrl)
  );

  brd_eq_nco #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .in_nco_valid    (in_nco_valid),
      .nco_in_ready    (nco_in_ready),
      .in_nco_samples  (in_nco_samples),
      .in_nco_ctrl     (in_nco_ctrl),
      .ted_nco_valid   (ted_nco_valid),
      .ted_nco_read    (ted_nco_read),
      .ted_nco_beat    (ted_nco_beat),
      .ted_nco_error   (ted_nco_error),
      .zps_nco_valid   (zps_nco_valid),
      .zps_nco_read    (zps_nco_read),
      .zps_nco_freq    (zps_nco_freq),
      .zps_nco_phase   (zps_nco_phase),
      .lms_nco_resolved(lms_nco_resolved),
      .out_nco_ready   (out_nco_ready),
      .nco_out_issue   (nco_out_issue),
      .nco_interp_valid(nco_interp_valid),
      .nco_interp_beat (nco_interp_beat),
      .nco_interp_taps (nco_interp_taps),
      .nco_interp_phase(nco_interp_phase)
  );

  brd_eq_interp #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_interp (
      .clk             (clk),
      .rst_n           (rst_n),
      .nco_interp_valid(nco_interp_valid),
      .nco_interp_beat (nco_interp_beat),
      .nco_interp_taps (nco_interp_taps),
      .nco_interp_phase(nco_interp_phase),
      .interp_fir_valid(interp_fir_valid),
      .interp_fir_beat (interp_fir_beat),
      .interp_fir_x    (interp_fir_x)
  );

  // Test controls
  string test_name;
  int read_total;
  int input_idle_percent;
  int credit_drop_percent;
  int ted_latency;
  logic reset_test;
  int reset_beat;
  int slot_base;
  int lms_latency;
  int failures;
  longint cycle;
  logic throughput;
  int throughput_freq;

  // Reads, by serial number
  read_t reads[$];
  expect_t expected[$][$];
  int slot_serial[READ_SLOTS];
  longint beat_accept_cycle[$][$];
  int sent_reads;
  int offer_serial;
  int done_reads;
  int global_expected;
  int latency_max;
  int formed_total;
  int records_checked;

  // Feedback stubs
  feedback_t ted_queue[$];
  feedback_t lms_queue[$];
  feedback_t zps_queue[$];
  feedback_t release_queue[$];

  // Throughput counts
  longint input_cycles;
  longint input_ready_cycles;
  longint output_span_start;
  longint output_cycles;
  longint output_valid_cycles;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    failures++;
    if (failures <= REPORT_LIMIT) begin
      $error("%0s", text);
    end
  endfunction

  // Timing errors, a fixed function of the read and the beat
  function automatic int te_value(input int serial, input int beat);
    int unsigned hash;
    int scale;
    hash = (serial * 32'd2654435761) ^ (beat * 32'd40503) ^ 32'h5bd1e995;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'd2246822519;
    hash = hash ^ (hash >> 13);
    scale = reads[serial].te_scale;
    if (scale == 0) begin
      return 0;
    end
    if (hash[7:0] == 8'd0) begin
      return hash[8] ? (1 << (TE_W - 1)) - 1 : -(1 << (TE_W - 1));
    end
    return int'($signed(hash[31:8]) % scale);
  endfunction

  // Reference of one read from the timing loop and interpolation rules
  function automatic void model_read(input int serial);
    read_t rd;
    longint freq;
    longint pos;
    longint period;
    int m;
    int jump;
    int sync_start;
    int gap;
    int last_sample;
    expect_t item;
    rd = reads[serial];
    gap = 1 << rd.params.zps_gap_log2;
    jump = rd.params.zps_start + 2 * gap + rd.params.zps_beats / 2;
    sync_start = jump + rd.params.acq_beats;
    freq = longint'(rd.params.freq_init) << (I_FRAC - P_FRAC);
    pos = longint'(SPAN) << P_FRAC;
    last_sample = SAMPLES_PER_BEAT * rd.beats - 1;
    expected[serial].delete();
    for (m = 0; m < MODEL_BEATS_MAX; m++) begin
      longint top;
      if (m > 0) begin
        longint u;
        longint scaled;
        longint prop;
        longint step;
        int kp;
        int ki;
        int k;
        logic acq;
        period = freq >>> (I_FRAC - P_FRAC);
        u = (m >= D_T) ? -longint'(te_value(serial, m - D_T)) : 0;
        k = m - D_T;
        acq = k >= jump && k < sync_start;
        kp = acq ? rd.params.kp_acq : rd.params.kp_trk;
        ki = acq ? rd.params.ki_acq : rd.params.ki_trk;
        scaled = u * 256;
        prop = (kp == GAIN_OFF) ? 0 : scaled >>> kp;
        if (prop < -PROP_LIMIT) prop = -PROP_LIMIT;
        if (prop > PROP_LIMIT - 1) prop = PROP_LIMIT - 1;
        step = (ki == GAIN_OFF) ? 0 : scaled >>> ki;
        freq = freq + step + ((m == jump) ? rd.jump_freq : 0);
        if (freq < FREQ_MIN) freq = FREQ_MIN;
        if (freq > FREQ_MAX) freq = FREQ_MAX;
        pos = pos + 8 * period + prop + ((m == jump) ? rd.jump_phase : 0);
      end
      period = freq >>> (I_FRAC - P_FRAC);
      top = ((pos + 7 * period) >>> P_FRAC) + INTERP_TAPS / 2;
      if (top > last_sample) begin
        break;
      end
      item = '{default: 0};
      item.beat = m;
      item.first = m == 0;
      item.period = int'(period);
      item.zps_a = m >= rd.params.zps_start && m < rd.params.zps_start + rd.params.zps_beats;
      item.zps_b = m >= rd.params.zps_start + gap &&
          m < rd.params.zps_start + gap + rd.params.zps_beats;
      item.acq = m >= jump && m < sync_start;
      item.sync_window = m >= sync_start && m < sync_start + rd.params.sync_beats;
      item.last_input_beat = int'(top) / SAMPLES_PER_BEAT;
      for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
        longint p;
        int n;
        int phase;
        int acc;
        int x;
        p = pos + lane * period;
        n = int'(p >>> P_FRAC);
        phase = int'((p >>> (P_FRAC - PHASE_W)) & ((1 << PHASE_W) - 1));
        acc = 0;
        for (int tap = 0; tap < INTERP_TAPS; tap++) begin
          acc += int'(INTERP_H[interp_set(INTERP_TAPS)][phase][tap]) *
              int'($signed(rd.samples[n-SPAN+tap]));
        end
        x = (acc + 16) >>> 5;
        if (x > (1 << (X_W - 1)) - 1) x = (1 << (X_W - 1)) - 1;
        if (x < -(1 << (X_W - 1))) x = -(1 << (X_W - 1));
        item.x[lane] = x;
      end
      expected[serial].push_back(item);
    end
    item = '{default: 0};
    item.end_token = 1'b1;
    item.beat = m;
    item.first = m == 0;
    item.length_error = rd.closed_by_limit;
    expected[serial].push_back(item);
  endfunction

  // Random read
  function automatic read_t make_read(input int serial);
    read_t rd;
    int gap_log2;
    rd.params = '0;
    rd.params.tag = TAG_W'($urandom);
    if (throughput) begin
      rd.params.freq_init = PERIOD_W'(throughput_freq);
      rd.params.kp_acq = 8;
      rd.params.ki_acq = 10;
      rd.params.kp_trk = 10;
      rd.params.ki_trk = 14;
      rd.params.zps_beats = 8;
      rd.params.zps_gap_log2 = 5;
      rd.params.zps_start = 4;
      rd.params.acq_beats = 24;
      rd.params.sync_beats = 48;
      rd.params.read_beats_max = 16'hFFFF;
      rd.beats = THROUGHPUT_READ_BEATS;
      rd.te_scale = 0;
    end else begin
      rd.params.freq_init = PERIOD_W'($urandom_range(983040, 1114112));
      rd.params.kp_acq = ($urandom_range(0, 5) == 0) ? GAIN_OFF : $urandom_range(0, 20);
      rd.params.ki_acq = ($urandom_range(0, 5) == 0) ? GAIN_OFF : $urandom_range(4, 30);
      rd.params.kp_trk = ($urandom_range(0, 5) == 0) ? GAIN_OFF : $urandom_range(0, 20);
      rd.params.ki_trk = ($urandom_range(0, 5) == 0) ? GAIN_OFF : $urandom_range(4, 30);
      gap_log2 = $urandom_range(2, 5);
      rd.params.zps_gap_log2 = gap_log2;
      rd.params.zps_beats = $urandom_range(1, (1 << gap_log2) < 16 ? (1 << gap_log2) : 16);
      rd.params.zps_start = $urandom_range(0, 20);
      rd.params.acq_beats = $urandom_range(0, 30);
      rd.params.sync_beats = $urandom_range(1, 30);
      rd.params.read_beats_max = 16'hFFFF;
      case ($urandom_range(0, 9))
        0: rd.beats = $urandom_range(1, 4);
        1, 2: rd.beats = $urandom_range(5, 60);
        default: rd.beats = $urandom_range(60, 260);
      endcase
      rd.te_scale = ($urandom_range(0, 4) == 0) ? 0 : (1 << $urandom_range(4, 16));
    end
    rd.closed_by_limit = 1'b0;
    if (!throughput && $urandom_range(0, 5) == 0) begin
      rd.params.read_beats_max = $urandom_range(1, rd.beats);
      rd.closed_by_limit = $urandom_range(0, 1);
      rd.beats = rd.params.read_beats_max;
    end
    rd.params.sync_pattern = $urandom;
    rd.params.lms_en = $urandom_range(0, 1);
    rd.load = !throughput && $urandom_range(0, 3) == 0;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      rd.shadow[tap] = COEF_W'($urandom);
    end
    rd.jump_freq = -longint'($signed(12'($urandom))) * (longint'(1) << (15 - gap_log2));
    rd.jump_phase = -longint'($signed(10'($urandom))) * 1024;
    if (throughput) begin
      rd.jump_freq = 0;
      rd.jump_phase = 0;
    end
    rd.samples = new[SAMPLES_PER_BEAT * rd.beats];
    foreach (rd.samples[i]) rd.samples[i] = ADC_W'($urandom);
    return rd;
  endfunction

  // Input driver
  // Reset in the middle of a read: every read not yet through is dropped,
  // and the next read starts from slot 0 with beat count 0.
  task automatic reset_in_traffic(input int serial);
    $display("reset in read %0d at cycle %0d", serial, cycle);
    s_axis_tvalid <= 1'b0;
    rst_n <= 1'b0;
    @(negedge clk);
    for (int older = 0; older <= serial; older++) begin
      if (expected[older].size() != 0) begin
        expected[older].delete();
        done_reads++;
      end
    end
    ted_queue.delete();
    lms_queue.delete();
    zps_queue.delete();
    release_queue.delete();
    global_expected = 0;
    slot_base = serial + 1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic drive_reads();
    expect_t no_records[$];
    longint no_cycles[$];
    for (int serial = 0; serial < read_total; serial++) begin
      read_t rd;
      rd = make_read(serial);
      reads.push_back(rd);
      expected.push_back(no_records);
      beat_accept_cycle.push_back(no_cycles);
      model_read(serial);
      formed_total += expected[serial].size() - 1;
      regs_in_params <= rd.params;
      regs_in_load_pending <= rd.load;
      regs_in_shadow <= rd.shadow;
      for (int beat = 0; beat < rd.beats; beat++) begin
        while (!throughput && $urandom_range(0, 99) < input_idle_percent) begin
          s_axis_tvalid <= 1'b0;
          @(posedge clk);
        end
        s_axis_tvalid <= 1'b1;
        offer_serial <= serial;
        for (int i = 0; i < SAMPLES_PER_BEAT; i++) begin
          s_axis_tdata[i*ADC_W+:ADC_W] <= rd.samples[SAMPLES_PER_BEAT*beat+i];
        end
        s_axis_tlast <= (beat == rd.beats - 1) && !rd.closed_by_limit;
        s_axis_tuser <= (beat == 0) ? rd.params.tag : TAG_W'($urandom);
        // tready comes from flops, so its value between the edges decides
        @(negedge clk);
        while (!s_axis_tready) @(negedge clk);
        @(posedge clk);
        beat_accept_cycle[serial].push_back(cycle);
        // The next read sets its own value at this edge after a one-beat read
        if (beat == 0 && rd.beats > 1) begin
          regs_in_load_pending <= 1'b0;
        end
        if (reset_test && serial == read_total / 2 && beat == reset_beat % rd.beats) begin
          reset_in_traffic(serial);
          break;
        end
      end
      sent_reads++;
    end
    s_axis_tvalid <= 1'b0;
  endtask

  // Monitors sample between the edges, where every signal of the cycle has
  // settled.

  // Parameter capture at the first beat, checked in the next cycle
  int capture_serial;
  logic capture_check;

  always @(negedge clk) begin
    if (capture_check) begin
      int slot;
      slot = (capture_serial - slot_base) % READ_SLOTS;
      if (in_units_params[slot].tag != reads[capture_serial].params.tag ||
          in_units_params[slot].freq_init != reads[capture_serial].params.freq_init ||
          in_units_params[slot].coef_load != reads[capture_serial].load) begin
        fail($sformatf("read %0d: parameter slot %0d holds tag %h freq %0d load %0d, expected %h %0d %0d",
                       capture_serial, slot, in_units_params[slot].tag,
                       in_units_params[slot].freq_init, in_units_params[slot].coef_load,
                       reads[capture_serial].params.tag, reads[capture_serial].params.freq_init,
                       reads[capture_serial].load));
      end
      if (reads[capture_serial].load && in_units_load_coef[slot] != reads[capture_serial].shadow) begin
        fail($sformatf("read %0d: load coefficients differ", capture_serial));
      end
    end
    capture_check = 1'b0;
    if (rst_n && s_axis_tvalid && s_axis_tready && !in_regs_read_open) begin
      int serial;
      serial = offer_serial;
      slot_serial[(serial-slot_base)%READ_SLOTS] = serial;
      capture_serial = serial;
      capture_check = 1'b1;
      if (in_regs_load_taken != regs_in_load_pending) begin
        fail($sformatf("read %0d: load taken %0d with load pending %0d", serial,
                       in_regs_load_taken, regs_in_load_pending));
      end
    end
  end

  // Interpolator output against the reference
  always @(negedge clk) begin
    if (rst_n && interp_fir_valid) begin
      int serial;
      expect_t item;
      serial = slot_serial[interp_fir_beat.read];
      if (expected[serial].size() == 0) begin
        fail($sformatf("read %0d: record beyond the expected ones", serial));
      end else begin
        item = expected[serial].pop_front();
        records_checked++;
        if (interp_fir_beat.end_token != item.end_token || interp_fir_beat.beat != item.beat ||
            interp_fir_beat.first != item.first ||
            interp_fir_beat.length_error != item.length_error ||
            interp_fir_beat.global_beat != GLOBAL_W'(global_expected)) begin
          fail($sformatf(
               "read %0d beat %0d: end %0d beat %0d first %0d length %0d global %0d, expected %0d %0d %0d %0d %0d",
               serial, item.beat, interp_fir_beat.end_token, interp_fir_beat.beat,
               interp_fir_beat.first, interp_fir_beat.length_error,
               interp_fir_beat.global_beat, item.end_token, item.beat, item.first,
               item.length_error, global_expected));
        end
        if (!item.end_token) begin
          global_expected++;
          if (interp_fir_beat.period != item.period || interp_fir_beat.zps_a != item.zps_a ||
              interp_fir_beat.zps_b != item.zps_b || interp_fir_beat.acq != item.acq ||
              interp_fir_beat.sync_window != item.sync_window) begin
            fail($sformatf("read %0d beat %0d: period %0d flags %b%b%b%b, expected %0d %b%b%b%b",
                           serial, item.beat, interp_fir_beat.period, interp_fir_beat.zps_a,
                           interp_fir_beat.zps_b, interp_fir_beat.acq,
                           interp_fir_beat.sync_window, item.period, item.zps_a, item.zps_b,
                           item.acq, item.sync_window));
          end
          for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
            if (int'($signed(interp_fir_x[lane])) != item.x[lane]) begin
              fail($sformatf("read %0d beat %0d lane %0d: x %0d, expected %0d", serial,
                             item.beat, lane, $signed(interp_fir_x[lane]), item.x[lane]));
            end
          end
          if (beat_accept_cycle[serial].size() > item.last_input_beat &&
              cycle - beat_accept_cycle[serial][item.last_input_beat] > latency_max) begin
            latency_max = cycle - beat_accept_cycle[serial][item.last_input_beat];
          end

          // Feedback of a formed beat
          ted_queue.push_back('{cycle + ted_latency + (throughput ? 0 : $urandom_range(0, 2)),
                                interp_fir_beat.read,
                                interp_fir_beat.beat, te_value(serial, interp_fir_beat.beat)});
          lms_queue.push_back('{cycle + lms_latency, 0, 0, 0});
          if (interp_fir_beat.beat == reads[serial].params.zps_start +
              (1 << reads[serial].params.zps_gap_log2) + reads[serial].params.zps_beats - 1) begin
            zps_queue.push_back('{cycle + ZPS_LATENCY, interp_fir_beat.read, serial, 0});
          end
        end else begin
          release_queue.push_back('{cycle + RELEASE_LATENCY, interp_fir_beat.read, 0, 0});
          done_reads++;
        end
      end
    end
  end

  // Feedback stubs, each in order and one item a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_nco_valid <= 1'b0;
      lms_nco_resolved <= 1'b0;
      zps_nco_valid <= 1'b0;
      out_in_release <= 1'b0;
    end else begin
      ted_nco_valid <= 1'b0;
      lms_nco_resolved <= 1'b0;
      zps_nco_valid <= 1'b0;
      out_in_release <= 1'b0;
      if (ted_queue.size() != 0 && ted_queue[0].due <= cycle) begin
        feedback_t item;
        item = ted_queue.pop_front();
        ted_nco_valid <= 1'b1;
        ted_nco_read <= item.read;
        ted_nco_beat <= item.beat;
        ted_nco_error <= item.error;
      end
      if (lms_queue.size() != 0 && lms_queue[0].due <= cycle) begin
        void'(lms_queue.pop_front());
        lms_nco_resolved <= 1'b1;
      end
      if (zps_queue.size() != 0 && zps_queue[0].due <= cycle) begin
        feedback_t item;
        item = zps_queue.pop_front();
        zps_nco_valid <= 1'b1;
        zps_nco_read <= item.read;
        zps_nco_freq <= FREQ_W'(reads[item.beat].jump_freq);
        zps_nco_phase <= PERIOD_W'(reads[item.beat].jump_phase);
      end
      if (release_queue.size() != 0 && release_queue[0].due <= cycle) begin
        feedback_t item;
        item = release_queue.pop_front();
        out_in_release <= 1'b1;
        out_in_release_read <= item.read;
      end
    end
  end

  // Output credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_nco_ready <= 1'b0;
    end else begin
      out_nco_ready <= throughput || $urandom_range(0, 99) >= credit_drop_percent;
    end
  end

  // Throughput counts over the middle of the run
  always @(negedge clk) begin
    if (rst_n && sent_reads > 0 && sent_reads < read_total - 1) begin
      input_cycles++;
      input_ready_cycles += s_axis_tready;
      output_cycles++;
      output_valid_cycles += interp_fir_valid;
    end
  end

  initial begin
    failures = 0;
    capture_check = 1'b0;
    cycle = 0;
    sent_reads = 0;
    done_reads = 0;
    global_expected = 0;
    latency_max = 0;
    formed_total = 0;
    records_checked = 0;
    input_cycles = 0;
    input_ready_cycles = 0;
    output_cycles = 0;
    output_valid_cycles = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("READS=%d", read_total)) read_total = 40;
    if (!$value$plusargs("IDLE=%d", input_idle_percent)) input_idle_percent = 20;
    if (!$value$plusargs("DROP=%d", credit_drop_percent)) credit_drop_percent = 20;
    if (!$value$plusargs("TED_LATENCY=%d", ted_latency)) ted_latency = 12;
    if (!$value$plusargs("LMS_LATENCY=%d", lms_latency)) lms_latency = 14;
    throughput = test_name == "fast" || test_name == "slow";
    reset_test = test_name == "reset";
    reset_beat = $urandom_range(0, 40);
    slot_base = 0;
    throughput_freq = (test_name == "fast") ? 1050673 : 1046478;
    if (throughput) read_total = THROUGHPUT_READS;
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    regs_in_params = '0;
    regs_in_load_pending = 1'b0;
    regs_in_shadow = '0;
    out_in_release_read = '0;
    ted_nco_read = '0;
    ted_nco_beat = '0;
    ted_nco_error = '0;
    zps_nco_read = '0;
    zps_nco_freq = '0;
    zps_nco_phase = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      drive_reads();
      begin
        longint limit;
        limit = 0;
        while (done_reads < read_total && limit < 2_000_000) begin
          @(posedge clk);
          limit++;
        end
        if (done_reads < read_total) begin
          fail($sformatf("watchdog: %0d of %0d reads done", done_reads, read_total));
        end
      end
    join
    repeat (50) @(posedge clk);
    foreach (expected[serial]) begin
      if (expected[serial].size() != 0) begin
        fail($sformatf("read %0d: %0d records missing", serial, expected[serial].size()));
      end
    end
    $display("reads %0d in %0d cycles, %0d records checked, %0d formed beats expected",
             done_reads, cycle, records_checked, formed_total);
    $display("largest latency from the last input beat to the interpolator output %0d cycles",
             latency_max);
    if (throughput) begin
      $display("s_axis_tready high in %0.2f%% and interpolated beats in %0.2f%% of %0d cycles",
               100.0 * input_ready_cycles / input_cycles,
               100.0 * output_valid_cycles / output_cycles, output_cycles);
    end
    if (failures == 0) begin
      $display("PASS brd_eq_nco_tb %0s", test_name);
      $display("TEST PASSED");
    end else begin
      $error("FAIL brd_eq_nco_tb %0s: %0d mismatches", test_name, failures);
    end
    $finish;
  end

endmodule
