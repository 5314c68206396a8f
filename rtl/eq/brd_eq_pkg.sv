// Word lengths, register map and the records passed between equalizer units
package brd_eq_pkg;

  localparam int SAMPLES_PER_BEAT = 8;
  localparam int TAG_W = 16;

  // Interpolation, 2^PHASE_W phases a sample
  localparam int PHASE_W = 5;
  localparam int H_W = 9;

  // Positions and the loop
  localparam int P_FRAC = 20;
  localparam int I_FRAC = 28;
  localparam int PERIOD_W = P_FRAC + 1;
  localparam int FREQ_W = I_FRAC + 1;
  localparam int TE_W = 24;
  localparam int GAIN_W = 5;
  localparam int GAIN_OFF = 31;
  localparam int PROP_LIMIT = 1 << 19;
  localparam int D_T = 32;
  localparam int D_L = 32;
  localparam logic [PERIOD_W-1:0] PERIOD_ONE = PERIOD_W'(1 << P_FRAC);
  localparam logic [PERIOD_W-1:0] PERIOD_MIN = PERIOD_W'((1 << P_FRAC) - (1 << (P_FRAC - 4)));
  localparam logic [PERIOD_W-1:0] PERIOD_MAX = PERIOD_W'((1 << P_FRAC) + (1 << (P_FRAC - 4)));

  // FIR and LMS
  localparam int COEF_W = 10;
  localparam int COEF_FRAC = 8;
  localparam int LMS_FRAC = 14;
  localparam int ACC_W = COEF_W + LMS_FRAC;
  localparam int MU_W = 4;
  localparam int LMS_SHIFT_UP = 4;

  // Zero-phase start
  localparam int ANGLE_W = 12;
  localparam int CORDIC_STEPS = 10;
  localparam int ZPS_BEATS_MAX = 16;
  localparam int GAP_LOG2_MIN = 2;
  localparam int GAP_LOG2_MAX = 7;

  // Mark
  localparam int SM_LEN_MIN = 3;
  localparam int SM_LEN_MAX = 32;
  localparam int THRESH_W = 14;

  // Reads in flight, each with a parameter slot
  localparam int READ_SLOTS = 4;
  localparam int READ_ID_W = 2;
  localparam int BEAT_W = 17;
  localparam int GLOBAL_W = 16;
  localparam int READ_BEATS_W = 16;
  localparam int MODE_BEATS_W = 10;

  // Registers of one read, sampled at its first beat
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PERIOD_W-1:0] freq_init;
    logic [GAIN_W-1:0] kp_acq;
    logic [GAIN_W-1:0] ki_acq;
    logic [GAIN_W-1:0] kp_trk;
    logic [GAIN_W-1:0] ki_trk;
    logic signed [7:0] target0;
    logic signed [7:0] target1;
    logic signed [7:0] target2;
    logic [4:0] zps_beats;
    logic [2:0] zps_gap_log2;
    logic [7:0] zps_start;
    logic [MODE_BEATS_W-1:0] acq_beats;
    logic [MODE_BEATS_W-1:0] sync_beats;
    logic [SM_LEN_MAX-1:0] sync_pattern;
    logic [5:0] sm_len;
    logic [THRESH_W-1:0] sync_thresh;
    logic lms_en;
    logic [MU_W-1:0] lms_mu;
    logic [READ_BEATS_W-1:0] read_beats_max;
    logic coef_load;
  } brd_eq_params_t;

  // Input beat control, brd_eq_in to brd_eq_nco
  typedef struct packed {
    logic [READ_ID_W-1:0] read;
    logic first;
    logic last;
    logic length_error;
  } brd_eq_in_ctrl_t;

  // Interpolated beat, or the end token that follows the last formed beat
  // of a read. An end token carries no samples and gives the number of
  // formed beats in its beat field.
  typedef struct packed {
    logic end_token;
    logic [READ_ID_W-1:0] read;
    logic [BEAT_W-1:0] beat;
    logic [GLOBAL_W-1:0] global_beat;
    logic first;
    logic length_error;
    logic [PERIOD_W-1:0] period;
    logic zps_a;
    logic zps_b;
    logic acq;
    logic sync_window;
  } brd_eq_beat_t;

  // Outcome of the mark search, one a read
  typedef struct packed {
    logic [READ_ID_W-1:0] read;
    logic found;
    logic [BEAT_W-1:0] beat;
    logic [2:0] offset;
  } brd_eq_mark_t;

  // Register map, byte offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_FREQ_INIT = 12'h00C;
  localparam logic [11:0] REG_LOOP_GAIN = 12'h010;
  localparam logic [11:0] REG_TARGET = 12'h014;
  localparam logic [11:0] REG_ZPS = 12'h018;
  localparam logic [11:0] REG_MODE = 12'h01C;
  localparam logic [11:0] REG_SYNC_PATTERN = 12'h020;
  localparam logic [11:0] REG_SYNC_CTRL = 12'h024;
  localparam logic [11:0] REG_LMS = 12'h028;
  localparam logic [11:0] REG_READ_BEATS_MAX = 12'h02C;
  localparam logic [11:0] REG_READ_COUNT = 12'h030;
  localparam logic [11:0] REG_SYNC_MISS_COUNT = 12'h034;
  localparam logic [11:0] REG_SHORT_READ_COUNT = 12'h038;
  localparam logic [11:0] REG_LENGTH_ERROR_COUNT = 12'h03C;
  localparam logic [11:0] REG_FINAL_T = 12'h040;
  localparam logic [11:0] REG_ZPS_PHASE = 12'h044;
  localparam logic [11:0] REG_COEF = 12'h100;
  localparam logic [11:0] REG_COEF_LIVE = 12'h200;
  localparam logic [31:0] ID_VALUE = 32'h4244_4551;

  // Reset values that do not depend on parameters
  localparam logic [31:0] RESET_FREQ_INIT = 32'h0010_0000;
  localparam logic [31:0] RESET_LOOP_GAIN = 32'h0B07_0A08;
  localparam logic [31:0] RESET_ZPS = 32'h0000_0610;
  localparam logic [31:0] RESET_MODE = 32'h0040_0048;
  localparam logic [31:0] RESET_SYNC_PATTERN = 32'hD363_8F33;
  localparam logic [31:0] RESET_LMS = 32'h0000_0800;
  localparam int SYNC_THRESH_PER_TARGET0 = 55;
  localparam int READ_BEATS_EXTRA = 1024;

  // Reset target taps at a peak of 0.625 of full scale
  function automatic int target0_reset(input int out_w);
    return 5 << (out_w - 6);
  endfunction

  // Reset FIR set, the MMSE set of a PW50/T = 2 channel at 14 taps. A block
  // with fewer taps takes the taps around its MAIN_TAP, so the largest tap
  // always lands on MAIN_TAP.
  localparam int RESET_COEF_TAPS = 14;
  localparam int RESET_COEF_CENTRE = 6;
  localparam int RESET_COEF_TABLE[RESET_COEF_TAPS] = '{
      -4, -6, -1, 2, -112, 71, 364, 72, -112, 3, -2, -7, 0, -5
  };

  function automatic logic [COEF_W-1:0] coef_reset(input int n_taps, input int tap);
    return COEF_W'(RESET_COEF_TABLE[tap+RESET_COEF_CENTRE-(n_taps-1)/2]);
  endfunction

endpackage
