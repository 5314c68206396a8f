// Sizes, latencies, formats and helper functions shared by every unit
package brd_pkg;
  import brd_cfg_pkg::*;
  import brd_code_pkg::*;
  import brd_gf_pkg::*;

  // Configuration
  localparam int Z = CFG_Z;
  localparam int P = CFG_P;
  localparam int NB_COLS = CFG_NB_COLS;
  localparam int NB_ROWS = 3;
  localparam int N_M = CFG_N_M;
  localparam int W_M = CFG_W_M;
  localparam int W_APP = W_M + 2;
  localparam int W_IN = 6;
  localparam int GF_W = 4;
  localparam int Q = 16;
  localparam int NUM_DEV = 15;
  localparam int MSG_MAX = (1 << W_M) - 1;
  localparam int APP_MAX = (1 << W_APP) - 1;

  // Code sizes
  localparam int N = NB_COLS * Z;
  localparam int K = (NB_COLS - 3) * Z;
  localparam int M = NB_ROWS * Z;
  localparam int GROUPS = Z / P;
  localparam int INFO_COLS = NB_COLS - 3;

  // Memories
  localparam int NUM_CH_BUF = 3;
  localparam int CH_BANKS = 16;
  localparam int CH_DEPTH = (N + CH_BANKS - 1) / CH_BANKS;
  localparam int APP_SUB_DEPTH = (NB_COLS / 2) * GROUPS;
  localparam int C2V_DEPTH = NB_ROWS * GROUPS;
  localparam int BEATS_IN = N / 2;
  localparam int BEATS_OUT = (K + CH_BANKS - 1) / CH_BANKS;
  localparam int STG_DEPTH = BEATS_OUT;

  // Pipeline latencies, in cycles, counted from the cycle a command is on
  // the brd_sched outputs (see doc/units.rst)
  localparam int LAT_CMD_TO_RAM = 1;
  localparam int LAT_ISSUE_DATA = 6;
  localparam int LAT_VNU_ISSUE = 11;
  localparam int LAT_CNU_LAST_TO_NEW = 5;
  localparam int LAT_VNU_RETIRE = 5;
  localparam int LAT_MEM_WRITE = 2;
  localparam int LAT_V2C = LAT_ISSUE_DATA + LAT_VNU_ISSUE;
  localparam int LAT_LAST_TO_NEW = LAT_V2C + LAT_CNU_LAST_TO_NEW;
  localparam int LAT_LAST_TO_RETIRE = LAT_LAST_TO_NEW + LAT_VNU_RETIRE;
  localparam int LAT_LAST_TO_WRITE = LAT_LAST_TO_RETIRE + LAT_MEM_WRITE;
  localparam int ROUND_TRIP = LAT_LAST_TO_WRITE + NB_COLS - 1 - LAT_CMD_TO_RAM;
  localparam int ROUND_TRIP_MAX = 61;

  // Extrinsic buffer banks
  localparam int EXT_BANK_HOLD = LAT_LAST_TO_NEW + NB_COLS - LAT_ISSUE_DATA;
  localparam int NUM_EXT_BANKS = 1 + (EXT_BANK_HOLD - 1 + NB_COLS - 1) / NB_COLS;
  localparam int EXT_DEPTH = NB_COLS;

  // Index widths
  localparam int COL_W = $clog2(NB_COLS);
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int LAYER_W = 2;
  localparam int ROW_W = (Z > 1) ? $clog2(Z) : 1;
  localparam int LANE_W = (P > 1) ? $clog2(P) : 1;
  localparam int SEQ_W = 8;
  localparam int ITER_W = 5;
  localparam int BUF_W = $clog2(NUM_CH_BUF);
  localparam int EXT_BANK_W = (NUM_EXT_BANKS > 1) ? $clog2(NUM_EXT_BANKS) : 1;
  localparam int CH_ADDR_W = (CH_DEPTH > 1) ? $clog2(CH_DEPTH) : 1;
  localparam int APP_ADDR_W = (APP_SUB_DEPTH > 1) ? $clog2(APP_SUB_DEPTH) : 1;
  localparam int C2V_ADDR_W = (C2V_DEPTH > 1) ? $clog2(C2V_DEPTH) : 1;
  localparam int STG_ADDR_W = (STG_DEPTH > 1) ? $clog2(STG_DEPTH) : 1;
  localparam int BEAT_IN_W = $clog2(BEATS_IN + 1);
  localparam int TAG_W = 16;
  localparam int UNSAT_W = 12;
  localparam int CHANGED_W = 16;
  localparam int COUNT_W = 32;

  // Basic types
  typedef logic [GF_W-1:0] gf_t;
  typedef logic [W_M-1:0] msg_t;
  typedef logic [W_APP-1:0] app_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [EXT_BANK_W-1:0] ext_bank_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Channel symbol as stored, rel[eta] is R(eta)
  typedef struct packed {
    msg_t [NUM_DEV:1] rel;
    gf_t              hd;
  } ch_sym_t;

  // APP word indexed by field element
  typedef app_t [Q-1:0] app_word_t;

  // V2C list, entry 0 is always (0, 0)
  typedef struct packed {
    gf_t  eta;
    msg_t value;
  } v2c_entry_t;

  typedef struct packed {
    v2c_entry_t [N_M-1:0] entry;
    msg_t                 fill;
    gf_t                  hd;
  } v2c_t;

  // C2V message in delta form
  typedef struct packed {
    msg_t [NUM_DEV:1] rel;
    gf_t              hd;
  } c2v_t;

  // Compressed row state, stored per row in the C2V memory
  typedef struct packed {
    msg_t [NUM_DEV:1]   min1;
    msg_t [NUM_DEV:1]   min2;
    col_t [NUM_DEV:1]   idx1;
    col_t [NUM_DEV:1]   idx2;
    gf_t [NB_COLS-1:0]  col_hd;
    gf_t                beta;
  } row_state_t;

  localparam int ROW_STATE_W = $bits(row_state_t);

  // Extrinsic buffer word of one lane
  typedef struct packed {
    app_word_t t;
    gf_t       hd_old;
  } ext_word_t;

  // Issue command, also carried as the retire context
  typedef struct packed {
    layer_t    layer;
    group_t    group;
    col_t      column;
    seq_t      seq;
    buf_t      buffer;
    ext_bank_t ext_bank;
    logic      first_iter;
    logic      channel_src;
    logic      first_col;
    logic      last_col;
  } issue_cmd_t;

  // Sector result from brd_term to brd_out
  typedef struct packed {
    buf_t                 buffer;
    tag_t                 tag;
    logic                 converged;
    iter_t                iterations;
    logic [UNSAT_W-1:0]   unsatisfied;
    logic                 retry;
    logic                 length_error;
    logic                 from_staging;
  } sector_result_t;

  // Register values read by brd_term
  typedef struct packed {
    msg_t  offset;
    iter_t limit;
    logic  retry_enable;
    msg_t  retry_offset;
    iter_t retry_limit;
  } decode_regs_t;

  localparam int DEFAULT_OFFSET = 0;
  localparam int DEFAULT_LIMIT = 20;
  localparam int DEFAULT_RETRY_OFFSET = 1;
  localparam int DEFAULT_RETRY_LIMIT = 20;

  // Field arithmetic
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    return GF_MUL[a][b];
  endfunction

  // Block shift s(layer, column)
  function automatic row_t code_shift(input layer_t layer, input col_t column);
    return row_t'(CODE_SHIFT[layer][column]);
  endfunction

endpackage
