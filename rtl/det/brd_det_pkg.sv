// Word lengths, register map and the records passed between detector units
package brd_det_pkg;

  // Trellis
  localparam int NUM_STATES = 16;
  localparam int NUM_BRANCHES = 32;
  localparam int NUM_SETS = 8;
  localparam int NUM_TAPS = 3;
  localparam int SAMPLES_PER_BEAT = 8;
  localparam int BITS_PER_SYMBOL = 4;
  localparam int NUM_DEV = 15;

  // Register formats
  localparam int COEF_W = 8;
  localparam int BIAS_W = 8;
  localparam int MEAN_W = 16;
  localparam int GAIN_W = 8;
  localparam int GAIN_SHIFT_W = 4;
  localparam int TAG_W = 16;

  // Branch metrics and path metrics
  // A branch metric saturates at BM_MAX after its bias is added, so the
  // state spread is at most 4 * BM_MAX and a candidate differs from any other
  // by at most 5 * BM_MAX = 1,275, which PM_W = 12 holds below half its range.
  localparam int BM_SHIFT = 12;
  localparam int BM_W = 8;
  localparam int BM_MAX = (1 << BM_W) - 1;
  localparam int PM_W = 12;
  localparam int BMU_LATENCY = 5;
  localparam int REL_W = 6;
  localparam int REL_MAX = (1 << REL_W) - 1;

  // Output format of the decoder's input stream
  localparam int SYMBOL_W = 4 + NUM_DEV * REL_W;
  localparam int PAIR_W = 2 * SYMBOL_W;
  localparam int OUT_DATA_W = 192;

  // Field widths of the window records, fixed at their largest
  localparam int BEATS_W = 8;
  localparam int POST_W = 8;
  localparam int ROW_W = 8;

  // Parameter set of one bank, as software writes it
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic [GAIN_SHIFT_W-1:0] gain_shift;
    logic [NUM_SETS-1:0][BIAS_W-1:0] bias;
    logic [NUM_SETS-1:0][NUM_TAPS-1:0][COEF_W-1:0] coef;
    logic [NUM_BRANCHES-1:0][MEAN_W-1:0] mean;
  } brd_det_params_t;

  // Window open, in the cycle its first core beat is accepted
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic first;
    logic bank;
  } brd_det_open_t;

  // Window close, once the slicer writes nothing more into its slot
  typedef struct packed {
    logic [BEATS_W-1:0] core_beats;
    logic [POST_W-1:0] post_samples;
    logic last;
    logic tlast;
  } brd_det_close_t;

  // Window in an output slot, ready for the merge
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [BEATS_W-1:0] beats;
    logic last;
    logic tlast;
    logic bank;
  } brd_det_window_t;

  // Register map, byte offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_GAIN = 12'h00C;
  localparam logic [11:0] REG_SECTOR_COUNT = 12'h010;
  localparam logic [11:0] REG_LENGTH_ERROR_COUNT = 12'h014;
  localparam logic [11:0] REG_SET_BASE = 12'h100;
  localparam logic [11:0] REG_MEAN_BASE = 12'h200;
  localparam logic [31:0] ID_VALUE = 32'h42445431;

  // Sample slot rows ahead of a window core and after it
  function automatic int pre_samples(input int acquisition);
    return SAMPLES_PER_BEAT * ((acquisition + 2 + SAMPLES_PER_BEAT - 1) / SAMPLES_PER_BEAT);
  endfunction

  function automatic int post_rows(input int acquisition);
    return (acquisition + SAMPLES_PER_BEAT - 1) / SAMPLES_PER_BEAT;
  endfunction

  function automatic int slot_rows(input int window, input int acquisition);
    return pre_samples(acquisition) / SAMPLES_PER_BEAT + window / SAMPLES_PER_BEAT +
        post_rows(acquisition);
  endfunction

endpackage
