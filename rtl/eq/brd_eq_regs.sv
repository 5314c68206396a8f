// APB4 registers of the equalizer, without wait states. The response is
// decoded in the setup phase from the addressed register and the write data
// merged under the strobes, and a write that it accepted lands at the end of
// its access phase. The live values steer the read whose first beat is
// accepted next. The counters take each read in the cycle after its done, or
// a length error in the cycle after the read's closing input beat.
module brd_eq_regs
  import brd_eq_pkg::*;
#(
    parameter int OUT_W  = 8,
    parameter int N_TAPS = 10,
    parameter int N_BITS = 36480
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     apb_psel,
    input  logic                                     apb_penable,
    input  logic                                     apb_pwrite,
    input  logic           [ 11:0]                   apb_paddr,
    input  logic           [ 31:0]                   apb_pwdata,
    input  logic           [  3:0]                   apb_pstrb,
    // Protection types are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [  2:0]                   apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [ 31:0]                   apb_prdata,
    output logic                                     apb_pready,
    output logic                                     apb_pslverr,
    output brd_eq_params_t                           regs_in_params,
    output logic                                     regs_in_load_pending,
    output logic           [N_TAPS-1:0][COEF_W-1:0]  regs_in_shadow,
    input  logic                                     in_regs_load_taken,
    input  logic                                     in_regs_read_open,
    input  logic                                     in_regs_length_error,
    input  logic                                     out_regs_done,
    input  logic                                     out_regs_found,
    input  logic                                     out_regs_short,
    input  logic                                     out_regs_miss,
    input  logic           [N_TAPS-1:0][COEF_W-1:0]  out_regs_coef,
    input  logic           [PERIOD_W-1:0]            out_regs_period,
    input  logic signed    [ANGLE_W-1:0]             out_regs_phase,
    input  logic signed    [ANGLE_W-1:0]             out_regs_delta
);

  localparam int COUNT_W = 32;
  localparam int TAP_INDEX_W = 6;
  localparam int TARGET0_RESET = target0_reset(OUT_W);
  localparam int READ_BEATS_RESET = N_BITS / SAMPLES_PER_BEAT + READ_BEATS_EXTRA;

  // Fields
  localparam int CTRL_COEF_LOAD = 0;
  localparam int CTRL_CLEAR = 1;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_READ_OPEN = 1;
  localparam int FREQ_INIT_MIN = (1 << P_FRAC) - (1 << (P_FRAC - 4));
  localparam int FREQ_INIT_MAX = (1 << P_FRAC) + (1 << (P_FRAC - 4));
  localparam logic [31:0] LOOP_GAIN_FIELDS = 32'h1F1F_1F1F;
  localparam logic [31:0] TARGET_FIELDS = 32'h00FF_FFFF;
  localparam logic [31:0] ZPS_FIELDS = 32'h00FF_071F;
  localparam logic [31:0] MODE_FIELDS = 32'h03FF_03FF;
  localparam logic [31:0] SYNC_CTRL_FIELDS = 32'h3FFF_003F;
  localparam logic [31:0] LMS_FIELDS = 32'h0000_0F01;
  localparam logic [31:0] READ_BEATS_FIELDS = 32'h0000_FFFF;
  localparam logic [31:0] FREQ_INIT_FIELDS = 32'h001F_FFFF;
  localparam logic [31:0] CTRL_FIELDS = 32'h0000_0003;
  localparam logic [31:0] COEF_FIELDS = 32'((64'd1 << COEF_W) - 1);

  if (N_TAPS > (1 << TAP_INDEX_W) || READ_BEATS_RESET >= (1 << READ_BEATS_W)) begin : gen_sizes
    $error("parameters do not fit the register map");
  end
  if (SYNC_THRESH_PER_TARGET0 * TARGET0_RESET >= (1 << THRESH_W)) begin : gen_thresh
    $error("the reset threshold does not fit SYNC_THRESH");
  end

  typedef logic [COUNT_W-1:0] count_t;

  // Reset words
  localparam logic [31:0] RESET_TARGET = 32'((TARGET0_RESET << 16) | (2 * TARGET0_RESET << 8) |
      TARGET0_RESET);
  localparam logic [31:0] RESET_SYNC_CTRL = 32'((SYNC_THRESH_PER_TARGET0 * TARGET0_RESET << 16) |
      SM_LEN_MAX);
  localparam logic [31:0] RESET_READ_BEATS_MAX = 32'(READ_BEATS_RESET);

  // Live words, each holding its fields in place
  logic [31:0] freq_init_word;
  logic [31:0] loop_gain_word;
  logic [31:0] target_word;
  logic [31:0] zps_word;
  logic [31:0] mode_word;
  logic [31:0] sync_pattern_word;
  logic [31:0] sync_ctrl_word;
  logic [31:0] lms_word;
  logic [31:0] read_beats_word;
  logic [N_TAPS-1:0][COEF_W-1:0] shadow_coef;
  logic load_pending;

  // Counters and read-back
  count_t read_count;
  count_t sync_miss_count;
  count_t short_read_count;
  count_t length_error_count;
  logic [PERIOD_W-1:0] final_period;
  logic [ANGLE_W-1:0] final_phase;
  logic [ANGLE_W-1:0] final_delta;
  logic [N_TAPS-1:0][COEF_W-1:0] live_coef;

  // Address decode
  logic response_load;
  logic access;
  logic aligned;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic coef_hit;
  logic live_hit;
  logic misc_hit;
  logic ctrl_hit;
  logic rw_hit;
  logic mapped;
  logic [31:0] misc_word;
  logic [31:0] read_word;
  logic [31:0] strobe_mask;
  logic [31:0] merged;
  logic write_legal;
  logic write_refused;

  assign response_load = apb_psel && !(apb_penable && apb_pready);
  assign access = apb_psel && apb_penable && apb_pready;
  assign aligned = apb_paddr[1:0] == '0;
  assign tap_index = apb_paddr[2+:TAP_INDEX_W];
  assign coef_hit = aligned && apb_paddr[11:8] == REG_COEF[11:8] &&
      32'(tap_index) < N_TAPS;
  assign live_hit = aligned && apb_paddr[11:8] == REG_COEF_LIVE[11:8] &&
      32'(tap_index) < N_TAPS;
  assign ctrl_hit = apb_paddr == REG_CTRL;

  // Read words
  always_comb begin
    misc_hit = 1'b1;
    rw_hit = 1'b1;
    misc_word = '0;
    case (apb_paddr)
      REG_ID: begin
        misc_word = ID_VALUE;
        rw_hit = 1'b0;
      end
      REG_CTRL: rw_hit = 1'b0;
      REG_STATUS: begin
        misc_word[STATUS_PENDING] = load_pending;
        misc_word[STATUS_READ_OPEN] = in_regs_read_open;
        rw_hit = 1'b0;
      end
      REG_FREQ_INIT: misc_word = freq_init_word;
      REG_LOOP_GAIN: misc_word = loop_gain_word;
      REG_TARGET: misc_word = target_word;
      REG_ZPS: misc_word = zps_word;
      REG_MODE: misc_word = mode_word;
      REG_SYNC_PATTERN: misc_word = sync_pattern_word;
      REG_SYNC_CTRL: misc_word = sync_ctrl_word;
      REG_LMS: misc_word = lms_word;
      REG_READ_BEATS_MAX: misc_word = read_beats_word;
      REG_READ_COUNT: begin
        misc_word = read_count;
        rw_hit = 1'b0;
      end
      REG_SYNC_MISS_COUNT: begin
        misc_word = sync_miss_count;
        rw_hit = 1'b0;
      end
      REG_SHORT_READ_COUNT: begin
        misc_word = short_read_count;
        rw_hit = 1'b0;
      end
      REG_LENGTH_ERROR_COUNT: begin
        misc_word = length_error_count;
        rw_hit = 1'b0;
      end
      REG_FINAL_T: begin
        misc_word = 32'(final_period);
        rw_hit = 1'b0;
      end
      REG_ZPS_PHASE: begin
        misc_word = {4'b0, final_delta, 4'b0, final_phase};
        rw_hit = 1'b0;
      end
      default: begin
        misc_hit = 1'b0;
        rw_hit = 1'b0;
      end
    endcase
  end

  // The hits are exclusive, so the three groups merge with an OR.
  logic [31:0] shadow_word;
  logic [31:0] live_word;

  always_comb begin
    shadow_word = '0;
    live_word = '0;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      if (tap_index == TAP_INDEX_W'(tap)) begin
        shadow_word = 32'(shadow_coef[tap]);
        live_word = 32'(signed'(live_coef[tap]));
      end
    end
  end

  assign read_word = (misc_hit ? misc_word : '0) | (coef_hit ? shadow_word : '0) |
      (live_hit ? live_word : '0);

  assign mapped = misc_hit || coef_hit || live_hit;

  // Legal values of the merged word
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb[byte_index]}};
    end
  end

  assign merged = (read_word & ~strobe_mask) | (apb_pwdata & strobe_mask);

  // Each check merges the write data with its own register word, not with
  // the read word, so the address only selects among finished checks. CTRL,
  // CLEAR and the coefficient writes take their own merged words too.
  function automatic logic [31:0] merge(input logic [31:0] word, input logic [31:0] mask,
                                        input logic [31:0] data);
    return (word & ~mask) | (data & mask);
  endfunction

  logic [31:0] ctrl_merged;
  logic [31:0] freq_init_merged;
  logic [31:0] loop_gain_merged;
  logic [31:0] target_merged;
  logic [31:0] zps_merged;
  logic [31:0] mode_merged;
  logic [31:0] sync_ctrl_merged;
  logic [31:0] lms_merged;
  logic [31:0] read_beats_merged;
  logic [31:0] coef_merged;

  assign ctrl_merged = merge('0, strobe_mask, apb_pwdata);
  assign freq_init_merged = merge(freq_init_word, strobe_mask, apb_pwdata);
  assign loop_gain_merged = merge(loop_gain_word, strobe_mask, apb_pwdata);
  assign target_merged = merge(target_word, strobe_mask, apb_pwdata);
  assign zps_merged = merge(zps_word, strobe_mask, apb_pwdata);
  assign mode_merged = merge(mode_word, strobe_mask, apb_pwdata);
  assign sync_ctrl_merged = merge(sync_ctrl_word, strobe_mask, apb_pwdata);
  assign lms_merged = merge(lms_word, strobe_mask, apb_pwdata);
  assign read_beats_merged = merge(read_beats_word, strobe_mask, apb_pwdata);
  assign coef_merged = merge(shadow_word, strobe_mask, apb_pwdata);

  always_comb begin
    write_legal = 1'b1;
    case (apb_paddr)
      REG_CTRL: write_legal = (ctrl_merged & ~CTRL_FIELDS) == '0;
      REG_FREQ_INIT: begin
        write_legal = (freq_init_merged & ~FREQ_INIT_FIELDS) == '0 &&
            freq_init_merged >= 32'(FREQ_INIT_MIN) && freq_init_merged <= 32'(FREQ_INIT_MAX);
      end
      REG_LOOP_GAIN: write_legal = (loop_gain_merged & ~LOOP_GAIN_FIELDS) == '0;
      REG_TARGET: write_legal = (target_merged & ~TARGET_FIELDS) == '0;
      // The gap field can hold no value above GAP_LOG2_MAX, so its upper
      // compare is constant at this package.
      /* verilator lint_off CMPCONST */
      REG_ZPS: begin
        write_legal = (zps_merged & ~ZPS_FIELDS) == '0 && zps_merged[4:0] != '0 &&
            zps_merged[4:0] <= 5'(ZPS_BEATS_MAX) && 32'(zps_merged[10:8]) >= GAP_LOG2_MIN &&
            32'(zps_merged[10:8]) <= GAP_LOG2_MAX &&
            32'(zps_merged[4:0]) <= (32'd1 << zps_merged[10:8]);
      end
      /* verilator lint_on CMPCONST */
      REG_MODE: write_legal = (mode_merged & ~MODE_FIELDS) == '0 && mode_merged[25:16] != '0;
      REG_SYNC_CTRL: begin
        write_legal = (sync_ctrl_merged & ~SYNC_CTRL_FIELDS) == '0 &&
            sync_ctrl_merged[5:0] >= 6'(SM_LEN_MIN) && sync_ctrl_merged[5:0] <= 6'(SM_LEN_MAX) &&
            sync_ctrl_merged[29:16] != '0;
      end
      REG_LMS: write_legal = (lms_merged & ~LMS_FIELDS) == '0;
      REG_READ_BEATS_MAX: begin
        write_legal = (read_beats_merged & ~READ_BEATS_FIELDS) == '0 &&
            read_beats_merged[15:0] != '0;
      end
      default: write_legal = !coef_hit || (coef_merged & ~COEF_FIELDS) == '0;
    endcase
  end

  assign write_refused = !(rw_hit || ctrl_hit || coef_hit) || !write_legal;

  // Response
  assign apb_pready = rst_n;

  // These two flops have no reset and load in every cycle. An access held up
  // by reset is then answered from the reset state, and between accesses both
  // read zero.
  always_ff @(posedge clk) begin
    apb_pslverr <= response_load && (!mapped || (apb_pwrite && write_refused));
    apb_prdata  <= (response_load && !apb_pwrite && mapped) ? read_word : '0;
  end

  // Accepted writes
  logic write_accept;
  logic load_write;
  logic counter_clear;
  logic [N_TAPS-1:0] coef_write;

  assign write_accept = access && apb_pwrite && !apb_pslverr;
  assign load_write = write_accept && ctrl_hit && ctrl_merged[CTRL_COEF_LOAD];
  assign counter_clear = write_accept && ctrl_hit && ctrl_merged[CTRL_CLEAR];

  always_comb begin
    for (int tap = 0; tap < N_TAPS; tap++) begin
      coef_write[tap] = write_accept && coef_hit && tap_index == TAP_INDEX_W'(tap);
    end
  end

  // Live registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_init_word <= RESET_FREQ_INIT;
      loop_gain_word <= RESET_LOOP_GAIN;
      target_word <= RESET_TARGET;
      zps_word <= RESET_ZPS;
      mode_word <= RESET_MODE;
      sync_pattern_word <= RESET_SYNC_PATTERN;
      sync_ctrl_word <= RESET_SYNC_CTRL;
      lms_word <= RESET_LMS;
      read_beats_word <= RESET_READ_BEATS_MAX;
    end else if (write_accept) begin
      if (apb_paddr == REG_FREQ_INIT) freq_init_word <= merged;
      if (apb_paddr == REG_LOOP_GAIN) loop_gain_word <= merged;
      if (apb_paddr == REG_TARGET) target_word <= merged;
      if (apb_paddr == REG_ZPS) zps_word <= merged;
      if (apb_paddr == REG_MODE) mode_word <= merged;
      if (apb_paddr == REG_SYNC_PATTERN) sync_pattern_word <= merged;
      if (apb_paddr == REG_SYNC_CTRL) sync_ctrl_word <= merged;
      if (apb_paddr == REG_LMS) lms_word <= merged;
      if (apb_paddr == REG_READ_BEATS_MAX) read_beats_word <= merged;
    end
  end

  for (genvar tap = 0; tap < N_TAPS; tap++) begin : gen_shadow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_coef[tap] <= coef_reset(N_TAPS, tap);
      end else if (coef_write[tap]) begin
        shadow_coef[tap] <= coef_merged[COEF_W-1:0];
      end
    end
  end

  // Coefficient load
  // A load written in the cycle of a first beat stays pending for the next
  // read, because the read that takes one clears only the older request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending <= 1'b0;
    end else if (load_write || in_regs_load_taken) begin
      load_pending <= load_write;
    end
  end

  // Parameters of the next read
  always_comb begin
    regs_in_params = '0;
    regs_in_params.freq_init = freq_init_word[PERIOD_W-1:0];
    regs_in_params.kp_acq = loop_gain_word[4:0];
    regs_in_params.ki_acq = loop_gain_word[12:8];
    regs_in_params.kp_trk = loop_gain_word[20:16];
    regs_in_params.ki_trk = loop_gain_word[28:24];
    regs_in_params.target0 = target_word[7:0];
    regs_in_params.target1 = target_word[15:8];
    regs_in_params.target2 = target_word[23:16];
    regs_in_params.zps_beats = zps_word[4:0];
    regs_in_params.zps_gap_log2 = zps_word[10:8];
    regs_in_params.zps_start = zps_word[23:16];
    regs_in_params.acq_beats = mode_word[9:0];
    regs_in_params.sync_beats = mode_word[25:16];
    regs_in_params.sync_pattern = sync_pattern_word;
    regs_in_params.sm_len = sync_ctrl_word[5:0];
    regs_in_params.sync_thresh = sync_ctrl_word[29:16];
    regs_in_params.lms_en = lms_word[0];
    regs_in_params.lms_mu = lms_word[11:8];
    regs_in_params.read_beats_max = read_beats_word[15:0];
    regs_in_params.coef_load = load_pending;
  end

  assign regs_in_load_pending = load_pending;
  assign regs_in_shadow = shadow_coef;

  // Read outcomes
  // Each read is counted in the cycle after its done, a length error in the
  // cycle after its closing input beat, and a clear keeps the reads counted in
  // its own cycle.
  typedef enum int {
    COUNT_READ,
    COUNT_SYNC_MISS,
    COUNT_SHORT_READ,
    COUNT_LENGTH_ERROR,
    NUM_COUNTERS
  } counter_e;

  logic [NUM_COUNTERS-1:0] count_event;
  count_t counter[NUM_COUNTERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event <= '0;
    end else begin
      count_event[COUNT_READ] <= out_regs_done && out_regs_found;
      count_event[COUNT_SYNC_MISS] <= out_regs_done && out_regs_miss;
      count_event[COUNT_SHORT_READ] <= out_regs_done && out_regs_found && out_regs_short;
      count_event[COUNT_LENGTH_ERROR] <= in_regs_length_error;
    end
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : gen_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (counter_clear || count_event[index]) begin
        counter[index] <= counter_clear ? count_t'(count_event[index]) : counter[index] + 1'b1;
      end
    end
  end

  assign read_count = counter[COUNT_READ];
  assign sync_miss_count = counter[COUNT_SYNC_MISS];
  assign short_read_count = counter[COUNT_SHORT_READ];
  assign length_error_count = counter[COUNT_LENGTH_ERROR];

  // Read-back of the last read that found its mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_period <= PERIOD_ONE;
      final_phase <= '0;
      final_delta <= '0;
    end else if (out_regs_done && out_regs_found) begin
      final_period <= out_regs_period;
      final_phase <= out_regs_phase;
      final_delta <= out_regs_delta;
    end
  end

  for (genvar tap = 0; tap < N_TAPS; tap++) begin : gen_live
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_coef[tap] <= coef_reset(N_TAPS, tap);
      end else if (out_regs_done && out_regs_found) begin
        live_coef[tap] <= out_regs_coef[tap];
      end
    end
  end

endmodule
