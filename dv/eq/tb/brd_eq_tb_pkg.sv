// Equalizer testbench types, register helpers and reference model calls
// Class members are not followed through their uses by the linter, and the
// classes share one file, so those two lints are off.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package brd_eq_tb_pkg;
  import brd_eq_pkg::*;
  import brd_eq_tb_cfg_pkg::*;

  `include "brd_eq_dpi.svh"

  // Sizes of the configuration
  localparam int IN_W = SAMPLES_PER_BEAT * CFG_ADC_W;
  localparam int OUT_DATA_W = SAMPLES_PER_BEAT * CFG_OUT_W;
  localparam int SECTOR_BEATS = CFG_N_BITS / SAMPLES_PER_BEAT;
  localparam int MAIN_TAP = (CFG_N_TAPS - 1) / 2;
  localparam int TARGET0_RESET = 5 << (CFG_OUT_W - 6);
  localparam int READ_BEATS_RESET = SECTOR_BEATS + READ_BEATS_EXTRA;

  // Default read format
  localparam int PREAMBLE_BITS = 2048;
  localparam int MARK_BITS = 32;
  localparam int TAIL_BITS = 64;
  localparam logic [31:0] WRITTEN_MARK = RESET_SYNC_PATTERN;

  localparam int CTRL_COEF_LOAD_BIT = 0;
  localparam int CTRL_CLEAR_BIT = 1;
  localparam logic [31:0] CTRL_COEF_LOAD = 32'h1 << CTRL_COEF_LOAD_BIT;
  localparam logic [31:0] CTRL_CLEAR = 32'h1 << CTRL_CLEAR_BIT;
  localparam int FREQ_MIN = 983040;
  localparam int FREQ_MAX = 1114112;

  // Register map
  typedef enum int {
    KIND_ID,
    KIND_CTRL,
    KIND_STATUS,
    KIND_FREQ_INIT,
    KIND_LOOP_GAIN,
    KIND_TARGET,
    KIND_ZPS,
    KIND_MODE,
    KIND_SYNC_PATTERN,
    KIND_SYNC_CTRL,
    KIND_LMS,
    KIND_READ_BEATS_MAX,
    KIND_COUNTER,
    KIND_FINAL_T,
    KIND_ZPS_PHASE,
    KIND_COEF,
    KIND_COEF_LIVE,
    KIND_UNMAPPED,
    KIND_UNALIGNED
  } register_kind_t;

  function automatic register_kind_t register_kind(input logic [11:0] address);
    if (address[1:0] != 2'b00) return KIND_UNALIGNED;
    case (address)
      REG_ID: return KIND_ID;
      REG_CTRL: return KIND_CTRL;
      REG_STATUS: return KIND_STATUS;
      REG_FREQ_INIT: return KIND_FREQ_INIT;
      REG_LOOP_GAIN: return KIND_LOOP_GAIN;
      REG_TARGET: return KIND_TARGET;
      REG_ZPS: return KIND_ZPS;
      REG_MODE: return KIND_MODE;
      REG_SYNC_PATTERN: return KIND_SYNC_PATTERN;
      REG_SYNC_CTRL: return KIND_SYNC_CTRL;
      REG_LMS: return KIND_LMS;
      REG_READ_BEATS_MAX: return KIND_READ_BEATS_MAX;
      REG_READ_COUNT, REG_SYNC_MISS_COUNT, REG_SHORT_READ_COUNT, REG_LENGTH_ERROR_COUNT:
      return KIND_COUNTER;
      REG_FINAL_T: return KIND_FINAL_T;
      REG_ZPS_PHASE: return KIND_ZPS_PHASE;
      default: ;
    endcase
    if (address >= REG_COEF && address < REG_COEF + 12'(4 * CFG_N_TAPS)) return KIND_COEF;
    if (address >= REG_COEF_LIVE && address < REG_COEF_LIVE + 12'(4 * CFG_N_TAPS))
      return KIND_COEF_LIVE;
    return KIND_UNMAPPED;
  endfunction

  function automatic logic [11:0] coef_address(input int tap);
    return REG_COEF + 12'(4 * tap);
  endfunction

  function automatic logic [11:0] coef_live_address(input int tap);
    return REG_COEF_LIVE + 12'(4 * tap);
  endfunction

  // Register words from fields
  function automatic logic [31:0] loop_gain_word(input int kp_acq, input int ki_acq,
                                                 input int kp_trk, input int ki_trk);
    return {3'b000, 5'(ki_trk), 3'b000, 5'(kp_trk), 3'b000, 5'(ki_acq), 3'b000, 5'(kp_acq)};
  endfunction

  function automatic logic [31:0] zps_word(input int beats, input int gap_log2, input int start);
    return {8'h00, 8'(start), 5'b00000, 3'(gap_log2), 3'b000, 5'(beats)};
  endfunction

  function automatic logic [31:0] mode_word(input int acq_beats, input int sync_beats);
    return {6'b000000, 10'(sync_beats), 6'b000000, 10'(acq_beats)};
  endfunction

  function automatic logic [31:0] sync_ctrl_word(input int sm_len, input int thresh);
    return {2'b00, 14'(thresh), 10'h000, 6'(sm_len)};
  endfunction

  function automatic logic [31:0] lms_word(input bit enable, input int mu);
    return {20'h00000, 4'(mu), 7'h00, enable};
  endfunction

  function automatic logic [31:0] target_word(input int target0, input int target1,
                                              input int target2);
    return {8'h00, 8'(target2), 8'(target1), 8'(target0)};
  endfunction

  function automatic int sign_extend(input logic [31:0] value, input int width);
    return int'(value << (32 - width)) >>> (32 - width);
  endfunction

  // Cover point values
  typedef enum int {
    OUTCOME_FULL,
    OUTCOME_SHORT,
    OUTCOME_MISS_SYNC_BEATS,
    OUTCOME_MISS_EARLY_END,
    OUTCOME_LENGTH_ERROR,
    OUTCOME_LENGTH_AT_TLAST,
    OUTCOME_NO_FORMED_BEAT
  } outcome_t;

  typedef enum int {
    LOAD_EVENT_TAKEN,
    LOAD_EVENT_MID_TRAFFIC,
    LOAD_EVENT_IN_FIRST_BEAT_CYCLE,
    LOAD_EVENT_WHILE_PENDING,
    LOAD_EVENT_PASSED_ON,
    LOAD_EVENT_WITH_CLEAR
  } load_event_t;

  // Seeded generator for gaps, stalls, tags and values, so that every
  // simulator sees the same stream for a seed (splitmix64)
  class brd_eq_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      longint unsigned mixed;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      return mixed[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function int range(int low, int high);
      int unsigned span;
      span = high - low + 1;
      return low + int'(below(span));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // Channel of a planned read
  typedef struct {
    real period;
    real pw50;
    real snr_db;
    real jitter_share;
    int gate;
    int data_bits;
    int tail;
    int truncate;
    int mark;
  } channel_t;

  // A read as the driver offers it: input beats up to the one with tlast,
  // taken from a model slot. The block may cut it into several reads at
  // READ_BEATS_MAX.
  class brd_eq_tb_read;
    int index;
    string kind_name;
    int seed;
    int slot;
    channel_t channel;
    logic [TAG_W-1:0] tag;
    int beats;
    bit tlast;
    int hold_beat;
    bit released;
    bit [IN_W-1:0] data[];
    longint first_cycle;
    longint last_in_cycle;

    function new();
      index = -1;
      kind_name = "";
      seed = 0;
      slot = -1;
      tag = '0;
      beats = 0;
      tlast = 1'b1;
      hold_beat = -1;
      released = 1'b0;
      first_cycle = -1;
      last_in_cycle = -1;
    endfunction

    function string describe();
      return $sformatf("read %0d tag 0x%04h %s beats %0d tlast %0d seed %0d t %0.4f gate %0d",
                       index, tag, kind_name, beats, tlast, seed, channel.period, channel.gate);
    endfunction

    // Input beats from the model slot
    function void fill_beats();
      int samples[8];
      data = new[beats];
      foreach (data[b]) begin
        void'(brd_eq_dpi_adc_beat(slot, b, samples));
        for (int i = 0; i < SAMPLES_PER_BEAT; i++)
          data[b][CFG_ADC_W*i+:CFG_ADC_W] = CFG_ADC_W'(samples[i]);
      end
    endfunction

    function void release_data();
      data.delete();
    endfunction
  endclass

  // A read as the block sees it, from a first beat to the beat that closes
  // it, with the sector the model expects back
  class brd_eq_tb_sector;
    int index;
    int slot;
    int read_index;
    int first_beat;
    int beats;
    bit length_error;
    bit tlast_at_limit;
    logic [TAG_W-1:0] tag;
    int outcome[BRD_EQ_OUT_WORDS];
    int out_beats;
    logic [OUT_DATA_W-1:0] expected[];
    bit expected_last[];
    logic [TAG_W-1:0] expected_tag[];
    longint in_cycles[];
    longint out_cycles[];
    longint first_cycle;
    longint last_in_cycle;
    longint last_out_cycle;
    int sync_end_beat;
    int sm_len;
    logic [31:0] sync_pattern;

    function new();
      index = -1;
      slot = -1;
      read_index = -1;
      first_beat = 0;
      beats = 0;
      length_error = 1'b0;
      tlast_at_limit = 1'b0;
      tag = '0;
      out_beats = 0;
      first_cycle = -1;
      last_in_cycle = -1;
      last_out_cycle = -1;
      sync_end_beat = 0;
      sm_len = MARK_BITS;
      sync_pattern = WRITTEN_MARK;
    endfunction

    function bit found();
      return outcome[BRD_EQ_OUT_FOUND] != 0;
    endfunction

    function int k_end();
      return outcome[BRD_EQ_OUT_K_END];
    endfunction

    function int data_samples();
      return outcome[BRD_EQ_OUT_DATA];
    endfunction

    function outcome_t kind();
      if (length_error) return OUTCOME_LENGTH_ERROR;
      if (tlast_at_limit) return OUTCOME_LENGTH_AT_TLAST;
      if (outcome[BRD_EQ_OUT_FORMED] == 0) return OUTCOME_NO_FORMED_BEAT;
      if (!found())
        return outcome[BRD_EQ_OUT_FORMED] >= sync_end_beat ? OUTCOME_MISS_SYNC_BEATS :
            OUTCOME_MISS_EARLY_END;
      if (outcome[BRD_EQ_OUT_SHORT] != 0) return OUTCOME_SHORT;
      return OUTCOME_FULL;
    endfunction

    function string describe();
      return $sformatf(
          "sector %0d (read %0d from beat %0d) tag 0x%04h beats %0d slot %0d found %0d k_end %0d n %0d",
          index, read_index, first_beat, tag, beats, slot, outcome[BRD_EQ_OUT_FOUND],
          outcome[BRD_EQ_OUT_K_END], outcome[BRD_EQ_OUT_DATA]);
    endfunction

    // Expected beats of a slot that has run
    function void fetch_expected();
      int samples[8];
      int last;
      int out_tag;
      brd_eq_dpi_outcome(slot, outcome);
      out_beats = outcome[BRD_EQ_OUT_BEATS];
      expected = new[out_beats];
      expected_last = new[out_beats];
      expected_tag = new[out_beats];
      out_cycles = new[out_beats];
      for (int b = 0; b < out_beats; b++) begin
        void'(brd_eq_dpi_out_beat(slot, b, samples, last, out_tag));
        for (int i = 0; i < SAMPLES_PER_BEAT; i++)
          expected[b][CFG_OUT_W*i+:CFG_OUT_W] = CFG_OUT_W'(samples[i]);
        expected_last[b] = last != 0;
        expected_tag[b] = TAG_W'(out_tag);
      end
    endfunction

    // Input beat that holds the last ADC sample used by the interpolation
    // of output beat b, or -1 when the beat carries no data sample
    function int last_input_beat(input int b);
      int sample;
      int beat;
      longint position;
      int period;
      int timing_error;
      int mode;
      int last_sample;
      longint point;
      if (!found() || 8 * b >= data_samples()) return -1;
      sample = k_end() + 1 + (8 * b + 7 < data_samples() ? 8 * b + 7 : data_samples() - 1);
      beat = sample / 8;
      if (brd_eq_dpi_trace(slot, beat, position, period, timing_error, mode, last_sample) < 0)
        return -2;
      point = position + longint'(sample % 8) * longint'(period);
      return int'((point >>> P_FRAC) + CFG_INTERP_TAPS / 2) / 8;
    endfunction

    // Input beat that completes the interpolated beat m (its last sample
    // floor(p(m, 7)) + INTERP_TAPS / 2), -1 when m was not formed
    function int beat_input_beat(input int m);
      longint position;
      int period;
      int timing_error;
      int mode;
      int last_sample;
      if (brd_eq_dpi_trace(slot, m, position, period, timing_error, mode, last_sample) < 0)
        return -1;
      return last_sample / 8;
    endfunction

    // Interpolated beat that holds the last data sample of output beat b
    function int last_data_beat(input int b);
      return (k_end() + 1 + (8 * b + 7 < data_samples() ? 8 * b + 7 : data_samples() - 1)) / 8;
    endfunction

    // Input beat after which the block can tell that output beat b is not
    // the last: its last sample ends an interpolated beat, so the next data
    // sample needs the next one. -1 when the beat is the last or the next
    // sample shares its interpolated beat.
    function int tlast_input_beat(input int b);
      if (!found() || b >= out_beats - 1 || (k_end() + 8 * b + 8) % 8 != 7) return -1;
      return beat_input_beat(last_data_beat(b) + 1);
    endfunction

    function void release_data();
      expected.delete();
      expected_last.delete();
      expected_tag.delete();
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
