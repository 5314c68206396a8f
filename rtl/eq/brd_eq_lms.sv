// Sign-error LMS and the live coefficient set. The timing detector hands
// over each formed beat in order with its error signs, and we sum the
// gradients in a tree and queue the update with its global beat number. An
// update is applied in the cycle after the FIR has taken the last beat that
// must not see it, so beat g always uses the updates of beats up to g - D_L.
// A COEF_LOAD replaces the set at the first formed beat of its read and
// drops every update of an earlier beat still queued or in flight.
module brd_eq_lms
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int N_TAPS = 10,
    localparam int X_W = ADC_W + 3
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_params_t [      READ_SLOTS-1:0]                     in_units_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef,
    // Beats entering the FIR
    input  logic                                                      interp_fir_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_beat_t                                              interp_fir_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [          N_TAPS-1:0][COEF_W-1:0]         lms_fir_coef,
    // Decided beats from the timing detector
    input  logic                                                      ted_lms_valid,
    input  logic           [        GLOBAL_W-1:0]                     ted_lms_global,
    input  logic                                                      ted_lms_first,
    input  logic                                                      ted_lms_update,
    input  logic           [            MU_W-1:0]                     ted_lms_mu,
    input  logic           [SAMPLES_PER_BEAT-1:0][           1:0]     ted_lms_sign,
    input  logic           [SAMPLES_PER_BEAT-1:0][       X_W-1:0]     ted_lms_x,
    output logic                                                      lms_nco_resolved
);

  localparam int MAIN_TAP = (N_TAPS - 1) / 2;
  localparam int LEFT_TAP = MAIN_TAP - 1;
  localparam int RIGHT_TAP = MAIN_TAP + 1;
  localparam int GRADIENT_TAPS = N_TAPS - 1;
  localparam int SINGLE_TAPS = N_TAPS - 3;
  localparam int HISTORY = N_TAPS - 1;
  localparam int WINDOW = HISTORY + SAMPLES_PER_BEAT;
  localparam int TERM_W = X_W + 1;
  localparam int GRADIENT_W = X_W + 4;
  localparam int DELTA_W = GRADIENT_W + LMS_SHIFT_UP;
  localparam int QUEUE_DEPTH = 32;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int SIGN_POSITIVE = 0;
  localparam int SIGN_NEGATIVE = 1;
  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = -(ACC_W + 1)'(1 << (ACC_W - 1));

  typedef logic signed [GRADIENT_W-1:0] gradient_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ACC_W:0] acc_next_t;

  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef struct packed {
    logic [GLOBAL_W-1:0] global_beat;
    delta_t pair;
    delta_t [SINGLE_TAPS-1:0] single;
  } update_t;

  typedef struct packed {
    logic [GLOBAL_W-1:0] global_beat;
    logic update;
    logic [MU_W-1:0] mu;
  } control_t;

  // Taps with a gradient skip MAIN_TAP, and the single taps also skip its
  // two neighbours
  function automatic int gradient_tap(input int index);
    return (index < MAIN_TAP) ? index : index + 1;
  endfunction

  function automatic int single_tap(input int index);
    return (index < LEFT_TAP) ? index : index + 3;
  endfunction

  function automatic int gradient_index(input int tap);
    return (tap < MAIN_TAP) ? tap : tap - 1;
  endfunction

  assign lms_nco_resolved = ted_lms_valid;

  // Stage control
  logic [5:1] valid_q;
  control_t [5:1] control_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], ted_lms_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (ted_lms_valid) begin
      control_q[1] <= '{global_beat: ted_lms_global, update: ted_lms_update, mu: ted_lms_mu};
    end
    for (int stage = 2; stage <= 5; stage++) begin
      if (valid_q[stage-1]) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  // Sample window
  logic [WINDOW-1:0][X_W-1:0] window;

  brd_eq_window #(
      .SAMPLE_W(X_W),
      .HISTORY (HISTORY),
      .SAMPLES (SAMPLES_PER_BEAT)
  ) u_window (
      .clk       (clk),
      .in_valid  (ted_lms_valid),
      .in_first  (ted_lms_first),
      .in_samples(ted_lms_x),
      .window    (window)
  );

  // Stage 1: signed terms
  term_t [GRADIENT_TAPS-1:0][SAMPLES_PER_BEAT-1:0] term_s1;

  always_ff @(posedge clk) begin
    if (ted_lms_valid) begin
      for (int index = 0; index < GRADIENT_TAPS; index++) begin
        for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++) begin
          term_t sample_x;
          sample_x = TERM_W'($signed(window[HISTORY+sample-gradient_tap(index)]));
          if (ted_lms_sign[sample][SIGN_POSITIVE]) begin
            term_s1[index][sample] <= sample_x;
          end else if (ted_lms_sign[sample][SIGN_NEGATIVE]) begin
            term_s1[index][sample] <= -sample_x;
          end else begin
            term_s1[index][sample] <= '0;
          end
        end
      end
    end
  end

  // Stages 2 to 4: gradient tree
  gradient_t [GRADIENT_TAPS-1:0][3:0] quarter_s2;
  gradient_t [GRADIENT_TAPS-1:0][1:0] half_s3;
  gradient_t [GRADIENT_TAPS-1:0] gradient_s4;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int index = 0; index < GRADIENT_TAPS; index++) begin
        for (int part = 0; part < 4; part++) begin
          quarter_s2[index][part] <= GRADIENT_W'(term_s1[index][2*part]) +
              GRADIENT_W'(term_s1[index][2*part+1]);
        end
      end
    end
    if (valid_q[2]) begin
      for (int index = 0; index < GRADIENT_TAPS; index++) begin
        for (int part = 0; part < 2; part++) begin
          half_s3[index][part] <= quarter_s2[index][2*part] + quarter_s2[index][2*part+1];
        end
      end
    end
    if (valid_q[3]) begin
      for (int index = 0; index < GRADIENT_TAPS; index++) begin
        gradient_s4[index] <= half_s3[index][0] + half_s3[index][1];
      end
    end
  end

  // Stage 5: common gradient of the neighbours, and the steps
  logic signed [GRADIENT_W:0] pair_sum;
  update_t update_s5;

  function automatic delta_t delta(input gradient_t gradient, input logic [MU_W-1:0] mu);
    return (DELTA_W'(gradient) <<< LMS_SHIFT_UP) >>> mu;
  endfunction

  assign pair_sum = (GRADIENT_W + 1)'(gradient_s4[gradient_index(LEFT_TAP)]) +
      (GRADIENT_W + 1)'(gradient_s4[gradient_index(RIGHT_TAP)]);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      update_s5.global_beat <= control_q[4].global_beat;
      update_s5.pair <= delta(GRADIENT_W'(pair_sum >>> 1), control_q[4].mu);
      for (int index = 0; index < SINGLE_TAPS; index++) begin
        update_s5.single[index] <=
            delta(gradient_s4[gradient_index(single_tap(index))], control_q[4].mu);
      end
    end
  end

  // Load at the first formed beat of a read
  // A read without a formed beat leaves its load to the next formed beat,
  // and a later read's own load replaces it. Each slot's load is prepared a
  // cycle ahead, so only the select by read lies in front of the FIR's
  // multipliers. A slot's registers are written when its read starts, many
  // cycles before its first beat reaches the FIR.
  logic interp_fir_formed;
  logic interp_fir_empty_read;
  logic [READ_ID_W-1:0] interp_fir_read;
  logic load;
  logic [N_TAPS-1:0][COEF_W-1:0] load_coef;
  logic carry_q;
  logic carry_next;
  logic [N_TAPS-1:0][COEF_W-1:0] carry_coef_q;
  logic [N_TAPS-1:0][COEF_W-1:0] carry_coef_next;
  logic [READ_SLOTS-1:0] slot_load_q;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] slot_coef_q;

  assign interp_fir_read = interp_fir_beat.read;
  assign interp_fir_formed = interp_fir_valid && !interp_fir_beat.end_token;
  assign interp_fir_empty_read = interp_fir_valid && interp_fir_beat.end_token &&
      interp_fir_beat.beat == '0 && in_units_params[interp_fir_read].coef_load;
  assign load = interp_fir_formed && interp_fir_beat.first && slot_load_q[interp_fir_read];
  assign load_coef = slot_coef_q[interp_fir_read];
  assign carry_next = interp_fir_empty_read || (carry_q && !load);
  assign carry_coef_next = interp_fir_empty_read ? in_units_load_coef[interp_fir_read] :
      carry_coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
      slot_load_q <= '0;
    end else begin
      carry_q <= carry_next;
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        slot_load_q[slot] <= in_units_params[slot].coef_load || carry_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    carry_coef_q <= carry_coef_next;
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      slot_coef_q[slot] <= in_units_params[slot].coef_load ? in_units_load_coef[slot] :
          carry_coef_next;
    end
  end

  // Updates of beats before a load are dropped until the load's own beat
  // comes through
  logic dropping_q;
  logic [GLOBAL_W-1:0] drop_global_q;
  logic reached_load;
  logic push;

  assign reached_load = update_s5.global_beat == drop_global_q;
  assign push = valid_q[5] && control_q[5].update && (!dropping_q || reached_load) && !load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
      drop_global_q <= '0;
    end else if (load) begin
      dropping_q <= 1'b1;
      drop_global_q <= interp_fir_beat.global_beat;
    end else if (valid_q[5] && reached_load) begin
      dropping_q <= 1'b0;
    end
  end

  // Queue of updates waiting for their beat
  // The head sits in its own register, so the accumulators start from a flop.
  // Formed beats reach the FIR with consecutive global numbers, so the beat
  // entering now is fir_next_q.
  update_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_W-1:0] read_q;
  logic [QUEUE_W-1:0] write_q;
  logic [QUEUE_W:0] stored_q;
  logic head_valid_q;
  update_t head_q;
  logic [GLOBAL_W-1:0] fir_next_q;
  logic head_due_q;
  logic head_edge_q;
  logic head_free;
  logic take_stored;
  logic bypass;
  logic store;
  logic apply;

  assign apply = head_valid_q && !load && (head_due_q || (interp_fir_formed && head_edge_q));
  assign head_free = !head_valid_q || apply;
  assign take_stored = head_free && stored_q != '0;
  assign bypass = push && head_free && stored_q == '0;
  assign store = push && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_next_q <= '0;
    end else if (interp_fir_formed) begin
      fir_next_q <= fir_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= '0;
      write_q      <= '0;
      stored_q     <= '0;
      head_valid_q <= 1'b0;
    end else if (load) begin
      read_q       <= '0;
      write_q      <= '0;
      stored_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (store) begin
        write_q <= write_q + 1'b1;
      end
      if (take_stored) begin
        read_q <= read_q + 1'b1;
      end
      stored_q <= stored_q + (QUEUE_W + 1)'(store) - (QUEUE_W + 1)'(take_stored);
      head_valid_q <= (head_valid_q && !apply) || take_stored || bypass;
    end
  end

  // Age of the head
  // apply enables every accumulator, so its two age checks come from flops.
  // They are formed for the beat count and the head of the next cycle, for
  // each head that can be there, and the head's own select picks one.
  logic [GLOBAL_W-1:0] fir_after;
  logic [2:0][GLOBAL_W-1:0] age_after;

  assign fir_after = fir_next_q + GLOBAL_W'(interp_fir_formed);
  assign age_after[0] = fir_after - head_q.global_beat;
  assign age_after[1] = fir_after - queue_q[read_q].global_beat;
  assign age_after[2] = fir_after - update_s5.global_beat;

  always_ff @(posedge clk) begin
    logic [2:0] due;
    logic [2:0] at_edge;
    for (int source = 0; source < 3; source++) begin
      due[source]  = age_after[source] >= GLOBAL_W'(D_L);
      at_edge[source] = age_after[source] == GLOBAL_W'(D_L - 1);
    end
    head_due_q  <= take_stored ? due[1] : (bypass ? due[2] : due[0]);
    head_edge_q <= take_stored ? at_edge[1] : (bypass ? at_edge[2] : at_edge[0]);
  end

  always_ff @(posedge clk) begin
    if (store) begin
      queue_q[write_q] <= update_s5;
    end
    if (take_stored) begin
      head_q <= queue_q[read_q];
    end else if (bypass) begin
      head_q <= update_s5;
    end
  end

  // Accumulators
  // The neighbours of MAIN_TAP move together or not at all, so their
  // difference stays as it was loaded.
  acc_t [N_TAPS-1:0] acc_q;
  acc_next_t [SINGLE_TAPS-1:0] single_next;
  acc_t left_next;
  acc_t right_next;
  logic [1:0] left_leaves;
  logic [1:0] right_leaves;
  logic [SINGLE_TAPS-1:0][1:0] single_leaves;
  logic pair_fits;

  // A step is DELTA_W bits wide, so the accumulator bits above it move by one
  // at most, and only a step from their top or bottom value leaves the range.
  // The range checks take the borrow of the low bits alone for that reason,
  // and the selects do not wait for the carry through the whole width.
  function automatic logic [1:0] leaves_range(input acc_t acc, input delta_t step);
    logic [DELTA_W:0] low;
    logic [ACC_W-DELTA_W-1:0] high;
    logic up;
    logic down;
    low = {1'b0, acc[DELTA_W-1:0]} - {1'b0, step};
    high = acc[ACC_W-1:DELTA_W];
    up = step[DELTA_W-1] && !low[DELTA_W];
    down = !step[DELTA_W-1] && low[DELTA_W];
    return {up && high == {1'b0, {(ACC_W - DELTA_W - 1) {1'b1}}},
            down && high == {1'b1, {(ACC_W - DELTA_W - 1) {1'b0}}}};
  endfunction

  if (DELTA_W >= ACC_W) begin : gen_step_width
    $error("the LMS step must be narrower than the accumulator");
  end

  assign left_next = acc_q[LEFT_TAP] - ACC_W'(head_q.pair);
  assign right_next = acc_q[RIGHT_TAP] - ACC_W'(head_q.pair);
  assign left_leaves = leaves_range(acc_q[LEFT_TAP], head_q.pair);
  assign right_leaves = leaves_range(acc_q[RIGHT_TAP], head_q.pair);
  assign pair_fits = left_leaves == '0 && right_leaves == '0;

  always_comb begin
    for (int index = 0; index < SINGLE_TAPS; index++) begin
      single_next[index] = (ACC_W + 1)'(acc_q[single_tap(index)]) -
          (ACC_W + 1)'(head_q.single[index]);
      single_leaves[index] = leaves_range(acc_q[single_tap(index)], head_q.single[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        acc_q[tap] <= {coef_reset(N_TAPS, tap), LMS_FRAC'(0)};
      end
    end else if (load) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        acc_q[tap] <= {load_coef[tap], LMS_FRAC'(0)};
      end
    end else if (apply) begin
      for (int index = 0; index < SINGLE_TAPS; index++) begin
        if (single_leaves[index][1]) begin
          acc_q[single_tap(index)] <= ACC_MAX[ACC_W-1:0];
        end else if (single_leaves[index][0]) begin
          acc_q[single_tap(index)] <= ACC_MIN[ACC_W-1:0];
        end else begin
          acc_q[single_tap(index)] <= single_next[index][ACC_W-1:0];
        end
      end
      if (pair_fits) begin
        acc_q[LEFT_TAP]  <= left_next;
        acc_q[RIGHT_TAP] <= right_next;
      end
    end
  end

  // Coefficients of the beat entering the FIR
  always_comb begin
    for (int tap = 0; tap < N_TAPS; tap++) begin
      lms_fir_coef[tap] = load ? load_coef[tap] : acc_q[tap][ACC_W-1-:COEF_W];
    end
  end

endmodule
