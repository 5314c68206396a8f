// Sample window, timing loop and beat issue. The loop runs ahead of the
// issue: as soon as the timing error of beat m - D_T (and at M_J the ZPS
// jump) is in, a five-stage pipeline steps F and P into beat m and pushes the
// lane indices and phases of the beat into a small position FIFO. The issue
// stage takes the FIFO head, drops the window beats that no later beat needs,
// and issues the beat once the window holds its last tap, the LMS has caught
// up and the output unit has room. A beat that would need a sample past the
// read's last beat is not formed, so the issue stage sends the end token
// instead and clears the window, the loop and the error queue for the next read.
module brd_eq_nco
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int INTERP_TAPS = 6
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  brd_eq_params_t  [      READ_SLOTS-1:0]                                in_units_params,
    input  logic                                                                  in_nco_valid,
    output logic                                                                  nco_in_ready,
    input  logic            [SAMPLES_PER_BEAT-1:0][      ADC_W-1:0]               in_nco_samples,
    input  brd_eq_in_ctrl_t                                                       in_nco_ctrl,
    input  logic                                                                  ted_nco_valid,
    input  logic            [       READ_ID_W-1:0]                                ted_nco_read,
    input  logic            [          BEAT_W-1:0]                                ted_nco_beat,
    input  logic signed     [            TE_W-1:0]                                ted_nco_error,
    input  logic                                                                  zps_nco_valid,
    input  logic            [       READ_ID_W-1:0]                                zps_nco_read,
    input  logic signed     [          FREQ_W-1:0]                                zps_nco_freq,
    input  logic signed     [        PERIOD_W-1:0]                                zps_nco_phase,
    input  logic                                                                  lms_nco_resolved,
    input  logic                                                                  out_nco_ready,
    output logic                                                                  nco_out_issue,
    output logic                                                                  nco_interp_valid,
    output brd_eq_beat_t                                                          nco_interp_beat,
    output logic            [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0]    nco_interp_taps,
    output logic            [SAMPLES_PER_BEAT-1:0][    PHASE_W-1:0]               nco_interp_phase
);

  // Window and positions
  localparam int WINDOW_BEATS = 5;
  localparam int COUNT_W = 3;
  localparam int SNAP_BEATS = 3;
  localparam int SNAP_SAMPLES = SNAP_BEATS * SAMPLES_PER_BEAT;
  localparam int SNAP_INDEX_W = 5;
  localparam int INDEX_W = 4;
  localparam int BASE_W = 3;
  localparam int OFFSET_W = P_FRAC + 3;
  localparam int LANE_POS_W = OFFSET_W + 1;
  localparam int POS_W = OFFSET_W + BASE_W;
  localparam int FREQ_SHIFT = I_FRAC - P_FRAC;

  // Loop arithmetic
  localparam int U_W = TE_W + 1;
  localparam int SCALED_W = U_W + 8;
  localparam int PROP_W = 20;
  localparam int CORR_W = PERIOD_W + 1;
  localparam int STEP_SUM_W = FREQ_W + 3;
  localparam int FREQ_SUM_W = STEP_SUM_W + 1;
  localparam int STEP_LIMIT_LOG2 = 26;
  localparam logic [FREQ_W-1:0] FREQ_MIN = {PERIOD_MIN, FREQ_SHIFT'(0)};
  localparam logic [FREQ_W-1:0] FREQ_MAX = {PERIOD_MAX, FREQ_SHIFT'(0)};
  localparam logic signed [STEP_SUM_W-1:0] JUMP_HIGH_NONE = -$signed(STEP_SUM_W'(FREQ_MAX)) - 1;
  localparam logic signed [STEP_SUM_W-1:0] JUMP_LOW_NONE = -$signed(STEP_SUM_W'(FREQ_MIN));

  // Queues
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = 3;
  localparam int QUEUE_DEPTH = D_T;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int LMS_COUNT_W = $clog2(D_L) + 1;
  localparam int BOUND_W = 12;

  typedef logic [SAMPLES_PER_BEAT-1:0][ADC_W-1:0] beat_samples_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    LOOP_IDLE,
    LOOP_SETUP,
    LOOP_RUN
  } loop_state_t;

  // Mode windows of a beat
  typedef struct packed {
    logic first;
    logic zps_a;
    logic zps_b;
    logic acq;
    logic sync_window;
  } beat_flags_t;

  // Beat bounds of a read, from its parameter slot
  typedef struct packed {
    bound_t zps_a_start;
    bound_t zps_a_end;
    bound_t zps_b_start;
    bound_t zps_b_end;
    bound_t jump;
    bound_t sync_start;
    bound_t sync_end;
    bound_t gain_acq_start;
    bound_t gain_acq_end;
  } bounds_t;

  // Fields of the parameter slot that the loop reads
  typedef struct packed {
    logic [PERIOD_W-1:0] freq_init;
    logic [GAIN_W-1:0] kp_acq;
    logic [GAIN_W-1:0] ki_acq;
    logic [GAIN_W-1:0] kp_trk;
    logic [GAIN_W-1:0] ki_trk;
    logic [4:0] zps_beats;
    logic [2:0] zps_gap_log2;
    logic [7:0] zps_start;
    logic [MODE_BEATS_W-1:0] acq_beats;
    logic [MODE_BEATS_W-1:0] sync_beats;
  } loop_params_t;

  // One beat in the position FIFO
  typedef struct packed {
    logic [SAMPLES_PER_BEAT-1:0][INDEX_W-1:0] index;
    logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] phase;
    logic [BASE_W-1:0] base_beat;
    logic [1:0] top;
    logic [PERIOD_W-1:0] period;
    beat_flags_t flags;
  } position_t;

  // Window
  beat_samples_t [WINDOW_BEATS-1:0] window_beats;
  count_t window_count;
  logic [BASE_W-1:0] window_base;
  logic window_has_last;
  count_t window_last_pos;
  logic window_length_error;
  logic [READ_ID_W-1:0] window_read;

  // Loop state
  loop_state_t loop_state;
  logic [READ_ID_W-1:0] loop_read;
  logic [BEAT_W-1:0] loop_beat;
  logic loop_gain_acq;
  logic [FIFO_PTR_W:0] loop_reserved;
  logic [FREQ_W-1:0] loop_freq;
  (* keep *) logic [PERIOD_W-1:0] loop_period;
  logic [POS_W-1:0] loop_pos;
  bounds_t read_bounds;
  logic [GAIN_W-1:0] read_kp_acq;
  logic [GAIN_W-1:0] read_ki_acq;
  logic [GAIN_W-1:0] read_kp_trk;
  logic [GAIN_W-1:0] read_ki_trk;

  // Error queue and ZPS jump
  logic signed [QUEUE_DEPTH-1:0][U_W-1:0] queue_entries;
  logic signed [U_W-1:0] queue_head;
  logic signed [U_W-1:0] queue_new;
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_PTR_W:0] queue_count;
  logic [BEAT_W-1:0] queue_push_beat;
  logic zps_held;
  logic signed [FREQ_W-1:0] zps_jump_freq;
  logic signed [STEP_SUM_W-1:0] zps_jump_high;
  logic signed [STEP_SUM_W-1:0] zps_jump_low;
  logic signed [PERIOD_W-1:0] zps_jump_phase;
  logic ted_valid_r;
  logic [READ_ID_W-1:0] ted_read_r;
  logic [BEAT_W-1:0] ted_beat_r;
  logic signed [TE_W-1:0] ted_error_r;

  // Loop pipeline
  logic loop_valid_l1;
  beat_flags_t loop_flags_l1;
  logic signed [SCALED_W-1:0] loop_prop_l1;
  logic signed [STEP_SUM_W-1:0] loop_step_l1;
  logic signed [FREQ_W-1:0] loop_jump_freq_l1;
  logic signed [STEP_SUM_W-1:0] loop_jump_high_l1;
  logic signed [STEP_SUM_W-1:0] loop_jump_low_l1;
  logic signed [PERIOD_W-1:0] loop_jump_phase_l1;
  logic loop_valid_l2;
  beat_flags_t loop_flags_l2;
  logic [FREQ_W-1:0] loop_step_l2;
  logic signed [STEP_SUM_W-1:0] loop_step_high_l2;
  logic signed [STEP_SUM_W-1:0] loop_step_low_l2;
  logic signed [CORR_W-1:0] loop_corr_l2;
  logic loop_valid_l3;
  beat_flags_t loop_flags_l3;
  logic [POS_W-1:0] loop_inc_l3;
  logic loop_valid_l4;
  beat_flags_t loop_flags_l4;
  logic [PERIOD_W-1:0] loop_period_l4;
  logic [SAMPLES_PER_BEAT-1:0][OFFSET_W-1:0] loop_lane_l4;

  // Position FIFO
  position_t [FIFO_DEPTH-1:0] fifo_entries;
  position_t fifo_head;
  logic [FIFO_PTR_W-1:0] fifo_wr_ptr;
  logic [FIFO_PTR_W-1:0] fifo_rd_ptr;
  logic [FIFO_PTR_W:0] fifo_count;

  // Issue counters
  logic [BEAT_W-1:0] issue_count;
  logic [GLOBAL_W-1:0] global_count;
  logic [LMS_COUNT_W-1:0] lms_outstanding;

  // Issue stages
  logic valid_i0;
  brd_eq_beat_t beat_i0;
  logic [SNAP_SAMPLES-1:0][ADC_W-1:0] snapshot_i0;
  logic [SAMPLES_PER_BEAT-1:0][INDEX_W-1:0] index_i0;
  logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] phase_i0;

  loop_params_t setup_params;
  bound_t setup_gap;
  bound_t setup_jump;
  bound_t setup_sync_start;
  logic in_accept;
  logic flush;
  logic loop_start;
  logic te_needed;
  logic te_ready;
  logic jump_needed;
  logic jump_ready;
  logic queue_push;
  logic queue_pop;
  logic zps_capture;
  logic fifo_push;
  position_t fifo_new;
  logic head_valid;
  logic [BASE_W-1:0] distance;
  count_t need;
  count_t drop_limit;
  count_t window_drop;
  count_t window_write_pos;
  logic beyond_read;
  logic issue_beat;
  logic issue_end;
  logic [SNAP_SAMPLES-1:0][ADC_W-1:0] snapshot;
  brd_eq_beat_t issue_record;

  // Window
  // A beat of the next read waits until the end token of this one has
  // cleared the window, so the window only ever holds one read.
  assign nco_in_ready = window_count < count_t'(WINDOW_BEATS) && !window_has_last;
  assign in_accept = in_nco_valid && nco_in_ready;

  // Issue checks on the FIFO head
  assign head_valid = fifo_count != '0;
  assign distance = fifo_head.base_beat - window_base;
  assign need = count_t'(distance) + count_t'(fifo_head.top);
  assign beyond_read = window_has_last && need > window_last_pos;
  assign issue_beat = head_valid && !beyond_read && window_count > need && out_nco_ready &&
      lms_outstanding < LMS_COUNT_W'(D_L);
  assign issue_end = head_valid && beyond_read && out_nco_ready;
  assign flush = issue_end;
  assign nco_out_issue = issue_beat || issue_end;

  // Window drop
  // Beats below the head's first tap are no longer needed by any later beat.
  // The read's last beat is kept until the end token.
  always_comb begin
    drop_limit = window_count;
    if (window_has_last && window_last_pos < drop_limit) begin
      drop_limit = window_last_pos;
    end
    window_drop = count_t'(distance) < drop_limit ? count_t'(distance) : drop_limit;
    if (!head_valid || flush) begin
      window_drop = '0;
    end
  end

  assign window_write_pos = window_count - window_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count        <= '0;
      window_base         <= '0;
      window_has_last     <= 1'b0;
      window_last_pos     <= '0;
      window_length_error <= 1'b0;
      window_read         <= '0;
    end else if (flush) begin
      window_count    <= '0;
      window_base     <= '0;
      window_has_last <= 1'b0;
    end else begin
      window_count <= window_write_pos + count_t'(in_accept);
      window_base  <= window_base + BASE_W'(window_drop);
      if (in_accept && in_nco_ctrl.last) begin
        window_has_last     <= 1'b1;
        window_last_pos     <= window_write_pos;
        window_length_error <= in_nco_ctrl.length_error;
      end else if (window_has_last) begin
        window_last_pos <= window_last_pos - window_drop;
      end
      if (in_accept && in_nco_ctrl.first) begin
        window_read <= in_nco_ctrl.read;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
      if (in_accept && window_write_pos == count_t'(slot)) begin
        window_beats[slot] <= in_nco_samples;
      end else if (window_drop == count_t'(1) && slot + 1 < WINDOW_BEATS) begin
        window_beats[slot] <= window_beats[slot+1];
      end else if (window_drop == count_t'(2) && slot + 2 < WINDOW_BEATS) begin
        window_beats[slot] <= window_beats[slot+2];
      end
    end
  end

  // Read setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_state <= LOOP_IDLE;
      loop_read  <= '0;
    end else begin
      case (loop_state)
        LOOP_IDLE: begin
          if (window_count != '0) begin
            loop_state <= LOOP_SETUP;
            loop_read  <= window_read;
          end
        end
        LOOP_SETUP: loop_state <= LOOP_RUN;
        default: begin
          if (flush) begin
            loop_state <= LOOP_IDLE;
          end
        end
      endcase
    end
  end

  always_comb begin
    setup_params = '{
        freq_init: in_units_params[loop_read].freq_init,
        kp_acq: in_units_params[loop_read].kp_acq,
        ki_acq: in_units_params[loop_read].ki_acq,
        kp_trk: in_units_params[loop_read].kp_trk,
        ki_trk: in_units_params[loop_read].ki_trk,
        zps_beats: in_units_params[loop_read].zps_beats,
        zps_gap_log2: in_units_params[loop_read].zps_gap_log2,
        zps_start: in_units_params[loop_read].zps_start,
        acq_beats: in_units_params[loop_read].acq_beats,
        sync_beats: in_units_params[loop_read].sync_beats
    };
  end
  assign setup_gap = bound_t'(1) << setup_params.zps_gap_log2;
  assign setup_jump = bound_t'(setup_params.zps_start) + (setup_gap << 1) +
      (bound_t'(setup_params.zps_beats) >> 1);
  assign setup_sync_start = setup_jump + bound_t'(setup_params.acq_beats);

  always_ff @(posedge clk) begin
    if (loop_state == LOOP_SETUP) begin
      read_bounds.zps_a_start <= bound_t'(setup_params.zps_start);
      read_bounds.zps_a_end <= bound_t'(setup_params.zps_start) + bound_t'(setup_params.zps_beats);
      read_bounds.zps_b_start <= bound_t'(setup_params.zps_start) + setup_gap;
      read_bounds.zps_b_end <= bound_t'(setup_params.zps_start) + setup_gap +
          bound_t'(setup_params.zps_beats);
      read_bounds.jump <= setup_jump;
      read_bounds.sync_start <= setup_sync_start;
      read_bounds.sync_end <= setup_sync_start + bound_t'(setup_params.sync_beats);
      read_bounds.gain_acq_start <= setup_jump + bound_t'(D_T);
      read_bounds.gain_acq_end <= setup_sync_start + bound_t'(D_T);
      read_kp_acq <= setup_params.kp_acq;
      read_ki_acq <= setup_params.ki_acq;
      read_kp_trk <= setup_params.kp_trk;
      read_ki_trk <= setup_params.ki_trk;
    end
  end

  // Error queue
  // Errors are registered at the port and stored negated, as the loop input
  // u. Only the next error of the loop's own read is taken, so a late error
  // of the read before never enters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_r <= 1'b0;
    end else begin
      ted_valid_r <= ted_nco_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ted_nco_valid) begin
      ted_read_r  <= ted_nco_read;
      ted_beat_r  <= ted_nco_beat;
      ted_error_r <= ted_nco_error;
    end
  end

  assign queue_push = ted_valid_r && loop_state == LOOP_RUN && ted_read_r == loop_read &&
      ted_beat_r == queue_push_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr    <= '0;
      queue_rd_ptr    <= '0;
      queue_count     <= '0;
      queue_push_beat <= '0;
    end else if (flush) begin
      queue_wr_ptr    <= '0;
      queue_rd_ptr    <= '0;
      queue_count     <= '0;
      queue_push_beat <= '0;
    end else begin
      queue_wr_ptr    <= queue_wr_ptr + QUEUE_PTR_W'(queue_push);
      queue_rd_ptr    <= queue_rd_ptr + QUEUE_PTR_W'(queue_pop);
      queue_count     <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) -
          (QUEUE_PTR_W + 1)'(queue_pop);
      queue_push_beat <= queue_push_beat + BEAT_W'(queue_push);
    end
  end

  assign queue_new = -U_W'(ted_error_r);

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_entries[queue_wr_ptr] <= queue_new;
    end
  end

  // The head is kept in its own register, loaded from the entry after it at
  // a pop and from the port when it is written, so that L0 starts from flops.
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_head <= (queue_push && queue_wr_ptr == queue_rd_ptr + QUEUE_PTR_W'(1)) ? queue_new :
          queue_entries[queue_rd_ptr+QUEUE_PTR_W'(1)];
    end else if (queue_push && queue_wr_ptr == queue_rd_ptr) begin
      queue_head <= queue_new;
    end
  end

  // ZPS jump of the read
  assign zps_capture = zps_nco_valid && loop_state == LOOP_RUN && zps_nco_read == loop_read &&
      !zps_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zps_held <= 1'b0;
    end else if (flush) begin
      zps_held <= 1'b0;
    end else if (zps_capture) begin
      zps_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (zps_capture) begin
      zps_jump_freq  <= zps_nco_freq;
      zps_jump_high  <= STEP_SUM_W'(zps_nco_freq) - $signed(STEP_SUM_W'(FREQ_MAX)) - STEP_SUM_W'(1);
      zps_jump_low   <= STEP_SUM_W'(zps_nco_freq) - $signed(STEP_SUM_W'(FREQ_MIN));
      zps_jump_phase <= zps_nco_phase;
    end
  end

  // Loop start, one beat a cycle at most
  assign te_needed = loop_beat >= BEAT_W'(D_T);
  assign te_ready = !te_needed || queue_count != '0;
  assign jump_needed = loop_beat == BEAT_W'(read_bounds.jump);
  assign jump_ready = !jump_needed || zps_held;
  assign loop_start = loop_state == LOOP_RUN && loop_reserved < (FIFO_PTR_W + 1)'(FIFO_DEPTH) &&
      te_ready && jump_ready;
  assign queue_pop = loop_start && te_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_beat     <= '0;
      loop_reserved <= '0;
    end else if (flush) begin
      loop_beat     <= '0;
      loop_reserved <= '0;
    end else begin
      loop_beat     <= loop_beat + BEAT_W'(loop_start);
      loop_reserved <= loop_reserved + (FIFO_PTR_W + 1)'(loop_start) -
          (FIFO_PTR_W + 1)'(issue_beat);
    end
  end

  // L1: gains and shifts of the error of beat m - D_T
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_l1 <= 1'b0;
      loop_valid_l2 <= 1'b0;
      loop_valid_l3 <= 1'b0;
      loop_valid_l4 <= 1'b0;
    end else begin
      loop_valid_l1 <= loop_start && !flush;
      loop_valid_l2 <= loop_valid_l1 && !flush;
      loop_valid_l3 <= loop_valid_l2 && !flush;
      loop_valid_l4 <= loop_valid_l3 && !flush;
    end
  end

  // Gain mode of the loop beat
  // We keep the mode of beat loop_beat in a flop, set from beat loop_beat + 1
  // at every start, so that L0 selects the gains without a compare. Beat 0
  // never takes the acquisition gains, because their first beat is at least
  // D_T.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_gain_acq <= 1'b0;
    end else if (flush) begin
      loop_gain_acq <= 1'b0;
    end else if (loop_start) begin
      loop_gain_acq <= loop_beat + BEAT_W'(1) >= BEAT_W'(read_bounds.gain_acq_start) &&
          loop_beat + BEAT_W'(1) < BEAT_W'(read_bounds.gain_acq_end);
    end
  end

  // L1 loads in every cycle of the run and only loop_valid_l1 marks a start,
  // which keeps the late loop_start off the enables of these flops.
  always_ff @(posedge clk) begin
    if (loop_state == LOOP_RUN) begin
      logic signed [U_W-1:0] u;
      logic signed [SCALED_W-1:0] scaled;
      logic [GAIN_W-1:0] kp;
      logic [GAIN_W-1:0] ki;
      logic [BEAT_W-1:0] m;
      logic signed [SCALED_W-1:0] step;
      m = loop_beat;
      u = te_needed ? queue_head : '0;
      scaled = {u, 8'b0};
      kp = loop_gain_acq ? read_kp_acq : read_kp_trk;
      ki = loop_gain_acq ? read_ki_acq : read_ki_trk;
      if (kp == GAIN_W'(GAIN_OFF)) begin
        loop_prop_l1 <= '0;
      end else begin
        loop_prop_l1 <= scaled >>> kp;
      end
      if (ki == GAIN_W'(GAIN_OFF)) begin
        step = '0;
      end else begin
        step = scaled >>> ki;
      end
      if (step[SCALED_W-1:STEP_LIMIT_LOG2] != {(SCALED_W - STEP_LIMIT_LOG2){step[SCALED_W-1]}}) begin
        loop_step_l1 <= step[SCALED_W-1] ? -STEP_SUM_W'(1 << STEP_LIMIT_LOG2) :
            STEP_SUM_W'((1 << STEP_LIMIT_LOG2) - 1);
      end else begin
        loop_step_l1 <= STEP_SUM_W'(step);
      end
      loop_jump_freq_l1 <= jump_needed ? zps_jump_freq : '0;
      loop_jump_high_l1 <= jump_needed ? zps_jump_high : JUMP_HIGH_NONE;
      loop_jump_low_l1 <= jump_needed ? zps_jump_low : JUMP_LOW_NONE;
      loop_jump_phase_l1 <= jump_needed ? zps_jump_phase : '0;
      loop_flags_l1 <= '{
          first: m == '0,
          zps_a: m >= BEAT_W'(read_bounds.zps_a_start) && m < BEAT_W'(read_bounds.zps_a_end),
          zps_b: m >= BEAT_W'(read_bounds.zps_b_start) && m < BEAT_W'(read_bounds.zps_b_end),
          acq: m >= BEAT_W'(read_bounds.jump) && m < BEAT_W'(read_bounds.sync_start),
          sync_window: m >= BEAT_W'(read_bounds.sync_start) && m < BEAT_W'(read_bounds.sync_end)
      };
    end
  end

  // L2: clamps, jump terms
  // A step of 2^26 or more leaves the F range from anywhere in it, so L1
  // clamps the integral step there to shorten the integrator's add. The step
  // is also summed with the jump less F_MAX + 1 and less F_MIN, which gives
  // the integrator its clamp decision from two adds beside its own.
  always_ff @(posedge clk) begin
    if (loop_valid_l1) begin
      logic signed [PROP_W-1:0] prop;
      if (loop_prop_l1[SCALED_W-1:PROP_W-1] !=
          {(SCALED_W - PROP_W + 1){loop_prop_l1[SCALED_W-1]}}) begin
        prop = loop_prop_l1[SCALED_W-1] ? PROP_W'(-PROP_LIMIT) : PROP_W'(PROP_LIMIT - 1);
      end else begin
        prop = PROP_W'(loop_prop_l1);
      end
      loop_step_l2 <= FREQ_W'(loop_step_l1 + STEP_SUM_W'(loop_jump_freq_l1));
      loop_step_high_l2 <= loop_step_l1 + loop_jump_high_l1;
      loop_step_low_l2 <= loop_step_l1 + loop_jump_low_l1;
      loop_corr_l2  <= CORR_W'(prop) + CORR_W'(loop_jump_phase_l1);
      loop_flags_l2 <= loop_flags_l1;
    end
  end

  // L3: integrator F(m) and the position step 8 T(m - 1) + prop + dP
  // The period T(m) for L3 and L4 is a copy of the top bits of F in flops
  // of its own, kept apart in synthesis, so the integrator's flops drive only
  // its own adds.
  logic [FREQ_W-1:0] freq_next;

  // The two limit sums are built as carry-select adds, a low half and both
  // high halves side by side, so their signs do not wait for a carry through
  // all FREQ_SUM_W bits.
  localparam int SPLIT = FREQ_W / 2;
  localparam int HIGH_SUM_W = FREQ_SUM_W - SPLIT;

  function automatic logic signed [FREQ_SUM_W-1:0] split_sum(
      input logic [FREQ_W-1:0] freq, input logic signed [STEP_SUM_W-1:0] step);
    logic [SPLIT:0] low;
    logic [HIGH_SUM_W-1:0] high_plain;
    logic [HIGH_SUM_W-1:0] high_carry;
    low = {1'b0, freq[SPLIT-1:0]} + {1'b0, step[SPLIT-1:0]};
    high_plain = HIGH_SUM_W'(freq[FREQ_W-1:SPLIT]) + HIGH_SUM_W'($signed(step[STEP_SUM_W-1:SPLIT]));
    high_carry = HIGH_SUM_W'(freq[FREQ_W-1:SPLIT]) + HIGH_SUM_W'($signed(step[STEP_SUM_W-1:SPLIT])) +
        HIGH_SUM_W'(1);
    return $signed({low[SPLIT] ? high_carry : high_plain, low[SPLIT-1:0]});
  endfunction

  always_comb begin
    logic [FREQ_W-1:0] freq_sum;
    logic signed [FREQ_SUM_W-1:0] above_max;
    logic signed [FREQ_SUM_W-1:0] from_min;
    freq_sum = loop_freq + loop_step_l2;
    above_max = split_sum(loop_freq, loop_step_high_l2);
    from_min = split_sum(loop_freq, loop_step_low_l2);
    if (from_min < 0) begin
      freq_next = FREQ_MIN;
    end else if (above_max >= 0) begin
      freq_next = FREQ_MAX;
    end else begin
      freq_next = freq_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_state == LOOP_SETUP) begin
      loop_freq   <= {setup_params.freq_init, FREQ_SHIFT'(0)};
      loop_period <= setup_params.freq_init;
    end else if (loop_valid_l2) begin
      loop_freq   <= freq_next;
      loop_period <= freq_next[FREQ_W-1:FREQ_SHIFT];
    end
  end

  always_ff @(posedge clk) begin
    if (loop_valid_l2) begin
      loop_inc_l3 <= loop_flags_l2.first ? '0 :
          POS_W'({loop_period, 3'b000}) + POS_W'(loop_corr_l2);
      loop_flags_l3 <= loop_flags_l2;
    end
  end

  // L4: position P(m) and the lane offsets j T(m)
  always_ff @(posedge clk) begin
    if (loop_state == LOOP_SETUP) begin
      loop_pos <= '0;
    end else if (loop_valid_l3) begin
      loop_pos <= loop_pos + loop_inc_l3;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_valid_l3) begin
      for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
        loop_lane_l4[lane] <= OFFSET_W'(lane) * OFFSET_W'(loop_period);
      end
      loop_period_l4 <= loop_period;
      loop_flags_l4  <= loop_flags_l3;
    end
  end

  // Lane positions into the FIFO
  always_comb begin
    logic [INDEX_W+PHASE_W-1:0] lane_top;
    fifo_new.base_beat = loop_pos[POS_W-1:OFFSET_W];
    fifo_new.period = loop_period_l4;
    fifo_new.flags = loop_flags_l4;
    for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
      lane_top = (INDEX_W + PHASE_W)'((LANE_POS_W'(loop_pos[OFFSET_W-1:0]) +
                                       LANE_POS_W'(loop_lane_l4[lane])) >> (P_FRAC - PHASE_W));
      fifo_new.index[lane] = lane_top[INDEX_W+PHASE_W-1:PHASE_W];
      fifo_new.phase[lane] = lane_top[PHASE_W-1:0];
    end
    fifo_new.top = 2'((SNAP_INDEX_W'(fifo_new.index[SAMPLES_PER_BEAT-1]) +
                       SNAP_INDEX_W'(INTERP_TAPS - 1)) >> 3);
  end

  assign fifo_push = loop_valid_l4 && !flush;

  // Position FIFO
  // The loop reserves an entry at its start, so a push always finds room.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else if (flush) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      fifo_wr_ptr <= fifo_wr_ptr + FIFO_PTR_W'(fifo_push);
      fifo_rd_ptr <= fifo_rd_ptr + FIFO_PTR_W'(issue_beat);
      fifo_count  <= fifo_count + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(issue_beat);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_entries[fifo_wr_ptr] <= fifo_new;
    end
  end

  // The head has its own register, like the error queue's, because the
  // window drop and the issue checks behind it fill the cycle.
  always_ff @(posedge clk) begin
    if (issue_beat) begin
      fifo_head <= (fifo_push && fifo_wr_ptr == fifo_rd_ptr + FIFO_PTR_W'(1)) ? fifo_new :
          fifo_entries[fifo_rd_ptr+FIFO_PTR_W'(1)];
    end else if (fifo_push && fifo_wr_ptr == fifo_rd_ptr) begin
      fifo_head <= fifo_new;
    end
  end

  // Issue counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count     <= '0;
      global_count    <= '0;
      lms_outstanding <= '0;
    end else begin
      issue_count <= flush ? '0 : issue_count + BEAT_W'(issue_beat);
      global_count <= global_count + GLOBAL_W'(issue_beat);
      lms_outstanding <= lms_outstanding + LMS_COUNT_W'(issue_beat) -
          LMS_COUNT_W'(lms_nco_resolved);
    end
  end

  // I0: beat record and the three window beats from the head's first tap
  always_comb begin
    case (distance)
      BASE_W'(1): snapshot = {window_beats[3], window_beats[2], window_beats[1]};
      BASE_W'(2): snapshot = {window_beats[4], window_beats[3], window_beats[2]};
      default: snapshot = {window_beats[2], window_beats[1], window_beats[0]};
    endcase
  end

  always_comb begin
    issue_record = '{
        end_token: issue_end,
        read: loop_read,
        beat: issue_count,
        global_beat: global_count,
        first: issue_count == '0,
        length_error: issue_end && window_length_error,
        period: fifo_head.period,
        zps_a: fifo_head.flags.zps_a && !issue_end,
        zps_b: fifo_head.flags.zps_b && !issue_end,
        acq: fifo_head.flags.acq && !issue_end,
        sync_window: fifo_head.flags.sync_window && !issue_end
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i0 <= 1'b0;
      nco_interp_valid <= 1'b0;
    end else begin
      valid_i0 <= nco_out_issue;
      nco_interp_valid <= valid_i0;
    end
  end

  always_ff @(posedge clk) begin
    if (nco_out_issue) begin
      beat_i0     <= issue_record;
      snapshot_i0 <= snapshot;
      index_i0    <= fifo_head.index;
      phase_i0    <= fifo_head.phase;
    end
  end

  // I1: taps of each lane
  always_ff @(posedge clk) begin
    if (valid_i0) begin
      for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
        for (int tap = 0; tap < INTERP_TAPS; tap++) begin
          nco_interp_taps[lane][tap] <=
              snapshot_i0[SNAP_INDEX_W'(index_i0[lane])+SNAP_INDEX_W'(tap)];
        end
      end
      nco_interp_phase <= phase_i0;
      nco_interp_beat  <= beat_i0;
    end
  end

endmodule
