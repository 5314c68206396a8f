// Detector testbench types, register map helpers and reference model calls
// Class members are not followed through their uses by the linter, and the
// classes share one file, so those two lints are off.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package brd_det_tb_pkg;
  import brd_det_pkg::*;
  import brd_det_tb_cfg_pkg::*;

  `include "brd_det_dpi.svh"

  // Sizes of the configuration
  localparam int IN_W = SAMPLES_PER_BEAT * CFG_SAMPLE_W;
  localparam int WINDOW_BEATS = CFG_W / SAMPLES_PER_BEAT;
  localparam int SECTOR_BEATS = CFG_N_BITS / SAMPLES_PER_BEAT;
  localparam int WINDOWS_PER_SECTOR = (CFG_N_BITS + CFG_W - 1) / CFG_W;

  // Channel kinds of brd_det_dpi_channel
  localparam int CHANNEL_RANDOM = 0;
  localparam int CHANNEL_BITS = 1;
  localparam int CHANNEL_ASPERITY = 2;

  // Model sets: 0 and 1 hold generated tables, 4 + b mirrors bank b
  localparam int MODEL_SLOTS = 16;
  localparam int MODEL_SET_TRAINED = 0;
  localparam int MODEL_SET_SCRATCH = 1;
  localparam int MODEL_SET_BANK = 4;

  // Parameter set as register words: GAIN, SET[0..7], MEAN[0..31]
  localparam int PARAM_WORDS = 1 + NUM_SETS + NUM_BRANCHES;
  typedef logic [31:0] param_words_t[PARAM_WORDS];

  localparam logic [31:0] GAIN_RESET = 32'h0000_0001;
  localparam int CTRL_COMMIT_BIT = 0;
  localparam int CTRL_CLEAR_BIT = 1;

  function automatic logic [11:0] param_address(input int index);
    if (index == 0) return REG_GAIN;
    if (index <= NUM_SETS) return REG_SET_BASE + 12'(4 * (index - 1));
    return REG_MEAN_BASE + 12'(4 * (index - 1 - NUM_SETS));
  endfunction

  function automatic param_words_t reset_params();
    param_words_t words;
    foreach (words[i]) words[i] = i == 0 ? GAIN_RESET : 32'h0;
    return words;
  endfunction

  // Register map
  typedef enum int {
    KIND_ID,
    KIND_CTRL,
    KIND_STATUS,
    KIND_GAIN,
    KIND_SECTOR_COUNT,
    KIND_LENGTH_ERROR_COUNT,
    KIND_SET,
    KIND_MEAN,
    KIND_UNMAPPED,
    KIND_UNALIGNED
  } register_kind_t;

  function automatic register_kind_t register_kind(input logic [11:0] address);
    if (address[1:0] != 2'b00) return KIND_UNALIGNED;
    case (address)
      REG_ID: return KIND_ID;
      REG_CTRL: return KIND_CTRL;
      REG_STATUS: return KIND_STATUS;
      REG_GAIN: return KIND_GAIN;
      REG_SECTOR_COUNT: return KIND_SECTOR_COUNT;
      REG_LENGTH_ERROR_COUNT: return KIND_LENGTH_ERROR_COUNT;
      default: ;
    endcase
    if (address >= REG_SET_BASE && address < REG_SET_BASE + 12'(4 * NUM_SETS)) return KIND_SET;
    if (address >= REG_MEAN_BASE && address < REG_MEAN_BASE + 12'(4 * NUM_BRANCHES))
      return KIND_MEAN;
    return KIND_UNMAPPED;
  endfunction

  // Word index of a parameter register, or -1
  function automatic int param_index(input logic [11:0] address);
    case (register_kind(address))
      KIND_GAIN: return 0;
      KIND_SET: return 1 + int'(address[11:2] - REG_SET_BASE[11:2]);
      KIND_MEAN: return 1 + NUM_SETS + int'(address[11:2] - REG_MEAN_BASE[11:2]);
      default: return -1;
    endcase
  endfunction

  // Bits that must be zero in a written word
  function automatic logic [31:0] reserved_mask(input register_kind_t kind);
    case (kind)
      KIND_CTRL: return 32'hFFFF_FFFC;
      KIND_GAIN: return 32'hFFFF_F000;
      KIND_MEAN: return 32'hFFFF_0000;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] merge_strobes(input logic [31:0] old_value,
                                                input logic [31:0] new_value,
                                                input logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) merged[8*i+:8] = strobe[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    return merged;
  endfunction

  // Cover point values
  typedef enum int {
    FRAMING_FULL,
    FRAMING_EARLY,
    FRAMING_MISSING,
    FRAMING_ONE_BEAT,
    FRAMING_SHORT,
    FRAMING_ONE_BEAT_AFTER_FULL
  } framing_t;

  typedef enum int {
    REFUSAL_NONE,
    REFUSAL_UNMAPPED_READ,
    REFUSAL_UNALIGNED_READ,
    REFUSAL_UNMAPPED_WRITE,
    REFUSAL_UNALIGNED_WRITE,
    REFUSAL_READ_ONLY,
    REFUSAL_ILLEGAL_VALUE,
    REFUSAL_SHADOW_PENDING,
    REFUSAL_COMMIT_PENDING
  } refusal_t;

  typedef enum int {
    COMMIT_EVENT_IMMEDIATE_COPY,
    COMMIT_EVENT_DELAYED_COPY,
    COMMIT_EVENT_REFUSED,
    COMMIT_EVENT_WITH_CLEAR,
    COMMIT_EVENT_IN_FIRST_BEAT_CYCLE,
    COMMIT_EVENT_COPY_IN_FIRST_BEAT_CYCLE,
    COMMIT_EVENT_LAST_WINDOW_LEAVES
  } commit_event_t;

  // Seeded generator for gaps, stalls, tags and values, so that every
  // simulator sees the same stream for a seed (splitmix64)
  class brd_det_tb_rng;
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

  // One sector as the detector sees it: beats up to and including the one
  // that closes it, and what the model expects back
  class brd_det_tb_sector;
    int index;
    string kind_name;
    int kind;
    int seed;
    int snr_centi_db;
    int slot;
    logic [TAG_W-1:0] tag;
    int beats;
    bit tlast;
    framing_t framing;
    int hold_beat;
    bit released;
    bit [IN_W-1:0] data[];
    logic [OUT_DATA_W-1:0] expected[];
    int bank;
    longint first_cycle;
    longint last_in_cycle;
    longint last_out_cycle;

    function new();
      index = -1;
      kind_name = "";
      kind = CHANNEL_RANDOM;
      seed = 0;
      snr_centi_db = 0;
      slot = 0;
      tag = '0;
      beats = SECTOR_BEATS;
      tlast = 1'b1;
      framing = FRAMING_FULL;
      hold_beat = -1;
      released = 1'b0;
      bank = -1;
      first_cycle = -1;
      last_in_cycle = -1;
      last_out_cycle = -1;
    endfunction

    function bit length_error();
      return beats != SECTOR_BEATS || !tlast;
    endfunction

    function string describe();
      return $sformatf("sector %0d tag 0x%04h %s beats %0d tlast %0d seed %0d bank %0d", index, tag,
                       kind_name, beats, tlast, seed, bank);
    endfunction

    // Samples of the model slot into input beats
    function void fill_beats();
      int value;
      data = new[beats];
      foreach (data[b]) begin
        for (int i = 0; i < SAMPLES_PER_BEAT; i++) begin
          value = brd_det_dpi_sample(slot, SAMPLES_PER_BEAT * b + i);
          data[b][CFG_SAMPLE_W*i+:CFG_SAMPLE_W] = CFG_SAMPLE_W'(value);
        end
      end
    endfunction

    // Runs the model on the slot with the set that mirrors the bank
    function int detect();
      int words[6];
      int count;
      count = brd_det_dpi_detect(slot, MODEL_SET_BANK + bank, SAMPLES_PER_BEAT * beats);
      if (count != beats) return -1;
      expected = new[beats];
      foreach (expected[b]) begin
        brd_det_dpi_beat(slot, b, words);
        for (int i = 0; i < 6; i++) expected[b][32*i+:32] = words[i];
      end
      return 0;
    endfunction

    function void release_data();
      data.delete();
      expected.delete();
    endfunction
  endclass

  // A window between its opening input beat and its last output beat
  typedef struct {
    int sector;
    int bank;
    int last_beat;
  } window_t;

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
