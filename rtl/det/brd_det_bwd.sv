// Backward unit of an engine. Once a window has closed and its forward pass
// is close enough to its end, it reads the window's samples downwards from A
// bits past the core, or from the sector end, and runs the backward recursion
// from all states equal. Its first read only primes the history with two
// samples, because the branch of bit k also needs y(k-1) and y(k-2). At every
// symbol boundary of the core it reads alpha and hands alpha and beta to the
// soft output. A window takes W + A - 3 cycles.
module brd_det_bwd
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32,
    localparam int INDEX_W = $clog2(slot_rows(W, A) * SAMPLES_PER_BEAT),
    localparam int SYMBOL_INDEX_W = $clog2(W / BITS_PER_SYMBOL)
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic            [                          1:0]              slot_ready,
    input  logic            [                          1:0]              slot_bank,
    input  logic            [                          1:0][BEATS_W-1:0] slot_core_beats,
    input  logic            [                          1:0][ POST_W-1:0] slot_post_samples,
    input  brd_det_params_t                                              params           [2],
    output logic                                                         start,
    output logic                                                         start_slot,
    output logic                                                         release_valid,
    output logic                                                         release_slot,
    output logic                                                         rd_en,
    output logic                                                         rd_slot,
    output logic            [                    ROW_W-1:0]              rd_row,
    input  logic            [SAMPLES_PER_BEAT*SAMPLE_W-1:0]              rd_data,
    output logic                                                         alpha_rd_en,
    output logic                                                         alpha_rd_slot,
    output logic            [           SYMBOL_INDEX_W-1:0]              alpha_rd_addr,
    output logic                                                         alpha_done,
    output logic                                                         soft_valid,
    output logic                                                         soft_slot,
    output logic                                                         soft_last,
    output logic                                                         soft_bank,
    output logic            [           SYMBOL_INDEX_W-1:0]              soft_symbol,
    output logic            [               NUM_STATES-1:0][   PM_W-1:0] soft_beta
);

  localparam int PRE = pre_samples(A);
  localparam int LANE_W = $clog2(SAMPLES_PER_BEAT);
  localparam int BIT_W = INDEX_W + 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(PRE + 2);
  localparam logic [INDEX_W-1:0] LAST_ROW_INDEX = INDEX_W'(PRE + SAMPLES_PER_BEAT - 1);

  typedef enum logic {
    PRIME,
    RUN
  } phase_e;

  typedef struct packed {
    logic valid;
    logic start;
    logic step;
    logic emit;
    logic last;
    logic slot;
    logic bank;
    logic [LANE_W-1:0] lane;
    logic [SYMBOL_INDEX_W-1:0] symbol;
  } control_t;

  // Control that travels with the branch metrics
  typedef struct packed {
    logic start;
    logic emit;
    logic last;
    logic slot;
    logic bank;
    logic [SYMBOL_INDEX_W-1:0] symbol;
  } late_t;

  // Window in progress
  logic active_q;
  logic slot_q;
  logic bank_q;
  phase_e phase_q;
  logic [INDEX_W-1:0] index_q;
  logic [BIT_W-1:0] core_end_q;
  logic emit_start_q;
  logic [SYMBOL_INDEX_W-1:0] top_symbol_q;

  logic finish;
  logic next_slot;
  logic [BIT_W-1:0] next_core_end;
  logic [BIT_W-1:0] bit_index;
  control_t control_s0;

  assign finish = active_q && phase_q == RUN && index_q == LAST_INDEX;
  assign next_slot = finish ? !slot_q : slot_q;
  assign start = (!active_q || finish) && slot_ready[next_slot];
  assign start_slot = next_slot;
  assign next_core_end = BIT_W'(PRE) + (BIT_W'(slot_core_beats[next_slot]) << LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      slot_q       <= 1'b0;
      bank_q       <= 1'b0;
      phase_q      <= PRIME;
      index_q      <= '0;
      core_end_q   <= '0;
      emit_start_q <= 1'b0;
      top_symbol_q <= '0;
    end else if (start) begin
      active_q     <= 1'b1;
      slot_q       <= next_slot;
      bank_q       <= slot_bank[next_slot];
      phase_q      <= PRIME;
      index_q      <= INDEX_W'(next_core_end + BIT_W'(slot_post_samples[next_slot]) - 1'b1);
      core_end_q   <= next_core_end;
      emit_start_q <= slot_post_samples[next_slot] == '0;
      top_symbol_q <= SYMBOL_INDEX_W'(2 * slot_core_beats[next_slot] - 1);
    end else if (finish) begin
      active_q <= 1'b0;
      slot_q   <= next_slot;
    end else if (active_q && phase_q == PRIME) begin
      index_q <= index_q - INDEX_W'(2);
      phase_q <= RUN;
    end else if (active_q) begin
      index_q <= index_q - 1'b1;
    end
  end

  // Sample read and its control
  // After the priming read, the read of sample i completes the branch of bit
  // i + 2. Beta at boundary PRE + 4(m + 1) belongs to symbol m, and the
  // start boundary is a symbol boundary itself when the window has no post
  // samples.
  assign bit_index = BIT_W'(index_q) + BIT_W'(2);

  always_comb begin
    control_s0       = '0;
    control_s0.valid = active_q;
    control_s0.start = phase_q == PRIME;
    control_s0.step  = phase_q == RUN;
    control_s0.last  = finish;
    control_s0.slot  = slot_q;
    control_s0.bank  = bank_q;
    control_s0.lane  = index_q[LANE_W-1:0];
    if (phase_q == PRIME) begin
      control_s0.emit   = emit_start_q;
      control_s0.symbol = top_symbol_q;
    end else begin
      control_s0.emit   = phase_q == RUN && bit_index[1:0] == 2'b00 && bit_index <= core_end_q;
      control_s0.symbol = SYMBOL_INDEX_W'((index_q - LAST_INDEX) >> 2);
    end
  end

  // A row is read once, at its highest sample or at the priming read, and
  // held in the read register. The slot is released once its lowest core row
  // is read, a few cycles before the pass ends.
  assign rd_en = active_q && (phase_q == PRIME || index_q[LANE_W-1:0] == LANE_W'(SAMPLES_PER_BEAT - 1));
  assign rd_slot = slot_q;
  assign rd_row = ROW_W'(index_q[INDEX_W-1:LANE_W]);
  assign release_valid = active_q && index_q == LAST_ROW_INDEX;
  assign release_slot = slot_q;

  // History of the last three samples, newest read lowest
  control_t control_s1;
  late_t late_s1;
  logic step_s2;
  logic bank_s2;
  late_t late_s2;
  logic [2:0][SAMPLE_W-1:0] history_s2;
  logic [2:0][SAMPLE_W-1:0] bmu_samples;

  assign late_s1 = '{
          start: control_s1.valid && control_s1.start,
          emit: control_s1.valid && control_s1.emit,
          last: control_s1.valid && control_s1.last,
          slot: control_s1.slot,
          bank: control_s1.bank,
          symbol: control_s1.symbol
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s1 <= '0;
      step_s2    <= 1'b0;
      bank_s2    <= 1'b0;
      late_s2    <= '0;
    end else begin
      control_s1 <= control_s0;
      step_s2    <= control_s1.valid && control_s1.step;
      bank_s2    <= control_s1.bank;
      late_s2    <= late_s1;
    end
  end

  // The two priming samples share a row, because the start boundary is a
  // multiple of 4
  logic [LANE_W-1:0] lower_lane;

  assign lower_lane = control_s1.lane - 1'b1;

  always_ff @(posedge clk) begin
    if (control_s1.valid && control_s1.start) begin
      history_s2 <= {
        SAMPLE_W'(0),
        rd_data[control_s1.lane*SAMPLE_W+:SAMPLE_W],
        rd_data[lower_lane*SAMPLE_W+:SAMPLE_W]
      };
    end else if (control_s1.valid) begin
      history_s2 <= {history_s2[1:0], rd_data[control_s1.lane*SAMPLE_W+:SAMPLE_W]};
    end
  end

  assign bmu_samples = {history_s2[0], history_s2[1], history_s2[2]};

  // Branch metrics, with the control delayed alongside
  logic bmu_valid;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] bmu_bm;
  late_t [BMU_LATENCY-1:0] late_bmu;

  brd_det_bmu #(
      .SAMPLE_W(SAMPLE_W)
  ) u_bmu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (step_s2),
      .in_bank   (bank_s2),
      .in_samples(bmu_samples),
      .params    (params),
      .out_valid (bmu_valid),
      .out_bm    (bmu_bm)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_bmu <= '0;
    end else begin
      late_bmu <= {late_bmu[BMU_LATENCY-2:0], late_s2};
    end
  end

  // Recursion
  late_t late_acs;
  logic emit_pm;
  logic last_pm;
  logic slot_pm;
  logic bank_pm;
  logic [SYMBOL_INDEX_W-1:0] symbol_pm;

  assign late_acs = late_bmu[BMU_LATENCY-1];

  brd_det_acs #(
      .BACKWARD(1'b1)
  ) u_acs (
      .clk  (clk),
      .rst_n(rst_n),
      .start(late_acs.start),
      .step (bmu_valid),
      .bm   (bmu_bm),
      .pm   (soft_beta)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_pm   <= 1'b0;
      last_pm   <= 1'b0;
      slot_pm   <= 1'b0;
      bank_pm   <= 1'b0;
      symbol_pm <= '0;
    end else begin
      emit_pm   <= late_acs.emit;
      last_pm   <= late_acs.last;
      slot_pm   <= late_acs.slot;
      bank_pm   <= late_acs.bank;
      symbol_pm <= late_acs.symbol;
    end
  end

  // Alpha read, one cycle ahead of beta
  assign alpha_rd_en   = late_acs.emit;
  assign alpha_rd_slot = late_acs.slot;
  assign alpha_rd_addr = late_acs.symbol;
  assign alpha_done    = late_acs.last;

  // Soft output
  assign soft_valid  = emit_pm;
  assign soft_slot   = slot_pm;
  assign soft_last   = last_pm;
  assign soft_bank   = bank_pm;
  assign soft_symbol = symbol_pm;

endmodule
