// Forward unit of an engine. It runs the forward recursion over the windows of
// its engine in order: from A bits ahead of the core with all states equal, or
// from the core with a zero history for the first window of a sector. Sample
// reads follow the slicer's write pointer and run BMU_LATENCY cycles ahead of
// the recursion, and alpha goes to the alpha store at every symbol boundary of
// the core. The first read of a window also fills the sample history and
// starts the recursion with its first step, so a window takes W + A cycles.
module brd_det_fwd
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
    input  logic            [                          1:0]              slot_first,
    input  logic            [                          1:0]              slot_bank,
    input  logic            [                          1:0]              slot_closed,
    input  logic            [                          1:0][BEATS_W-1:0] slot_core_beats,
    input  logic            [                          1:0][ POST_W-1:0] slot_post_samples,
    input  logic            [                          1:0][    ROW_W:0] slot_written_rows,
    input  brd_det_params_t                                              params           [2],
    output logic                                                         start,
    output logic                                                         start_slot,
    output logic                                                         finish,
    output logic                                                         finish_slot,
    output logic            [                          1:0]              tail,
    output logic                                                         rd_en,
    output logic                                                         rd_slot,
    output logic            [                    ROW_W-1:0]              rd_row,
    input  logic            [SAMPLES_PER_BEAT*SAMPLE_W-1:0]              rd_data,
    input  logic            [                 SAMPLE_W-1:0]              rd_next,
    output logic                                                         alpha_wr_en,
    output logic                                                         alpha_wr_slot,
    output logic            [           SYMBOL_INDEX_W-1:0]              alpha_wr_addr,
    output logic            [               NUM_STATES-1:0][   PM_W-1:0] alpha_wr_data
);

  localparam int PRE = pre_samples(A);
  localparam int LANE_W = $clog2(SAMPLES_PER_BEAT);
  localparam logic [INDEX_W-1:0] ACQUISITION_START = INDEX_W'(PRE - A);
  localparam logic [INDEX_W-1:0] CORE_START = INDEX_W'(PRE);
  localparam logic [INDEX_W-1:0] FULL_END = INDEX_W'(PRE + W - 1);

  // The two history samples ahead of the acquisition share a row, because
  // PRE - A - 2 is 2 or 6 when A is a multiple of 4. At 6 the first sample
  // of the acquisition opens the next row.
  localparam int PRIME_LANE = (PRE - A - 2) % SAMPLES_PER_BEAT;
  localparam logic [ROW_W-1:0] PRIME_ROW = ROW_W'((PRE - A - 2) / SAMPLES_PER_BEAT);
  localparam bit FIRST_IN_NEXT_ROW = PRIME_LANE + 2 == SAMPLES_PER_BEAT;

  // PRIME is the first read of a window, which also primes the history
  typedef enum logic {
    PRIME,
    RUN
  } phase_e;

  typedef struct packed {
    logic valid;
    logic start;
    logic store;
    logic zero;
    logic slot;
    logic bank;
    logic [LANE_W-1:0] lane;
    logic [SYMBOL_INDEX_W-1:0] symbol;
  } control_t;

  // Control that travels with the branch metrics
  typedef struct packed {
    logic start;
    logic store;
    logic slot;
    logic [SYMBOL_INDEX_W-1:0] symbol;
  } late_t;

  // Window in progress
  logic active_q;
  logic slot_q;
  logic first_q;
  logic bank_q;
  phase_e phase_q;
  logic [INDEX_W-1:0] index_q;

  logic zero;
  logic row_written;
  logic [INDEX_W-1:0] end_index;
  logic past_end;
  logic issue;
  logic next_slot;
  control_t control_s0;

  assign zero = first_q && phase_q == PRIME;
  assign row_written = (ROW_W + 1)'(index_q[INDEX_W-1:LANE_W]) < slot_written_rows[slot_q];
  assign end_index = slot_closed[slot_q] ?
      INDEX_W'(PRE - 1) + (INDEX_W'(slot_core_beats[slot_q]) << LANE_W) : FULL_END;

  // A pass that has caught up with the slicer reads the last sample of a row
  // before it knows whether the core goes on. If the window then closes at
  // that row, the pass ends there without another read.
  assign past_end = slot_closed[slot_q] && index_q == end_index + 1'b1;
  assign issue = active_q && !past_end && (slot_closed[slot_q] || row_written);
  assign finish = active_q && (past_end || (issue && index_q == end_index));
  assign finish_slot = slot_q;
  assign next_slot = finish ? !slot_q : slot_q;
  assign start = (!active_q || finish) && slot_ready[next_slot];
  assign start_slot = next_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      slot_q   <= 1'b0;
      first_q  <= 1'b0;
      bank_q   <= 1'b0;
      phase_q  <= PRIME;
      index_q  <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      slot_q   <= next_slot;
      first_q  <= slot_first[next_slot];
      bank_q   <= slot_bank[next_slot];
      phase_q  <= PRIME;
      index_q  <= slot_first[next_slot] ? CORE_START : ACQUISITION_START;
    end else if (finish) begin
      active_q <= 1'b0;
      slot_q   <= next_slot;
    end else if (issue) begin
      index_q <= index_q + 1'b1;
      phase_q <= RUN;
    end
  end

  // Backward start ahead of the finish
  // Once the window is closed the pass never waits, so its last alpha write
  // is a known number of cycles away. The backward pass reads its first alpha
  // word one cycle per post sample after its start, so it may start once no
  // more reads than that are left here. Because the flag is registered, one
  // more read would still be safe. We keep the compare strict as a cycle of
  // margin.
  logic [INDEX_W:0] reach;

  assign reach = (INDEX_W + 1)'(index_q) + (INDEX_W + 1)'(slot_post_samples[slot_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        tail[slot] <= active_q && slot_q == 1'(slot) && slot_closed[slot_q] &&
            reach > (INDEX_W + 1)'(end_index);
      end
    end
  end

  // Sample read and its control
  always_comb begin
    control_s0        = '0;
    control_s0.valid  = issue;
    control_s0.start  = phase_q == PRIME;
    control_s0.store  = index_q >= CORE_START && index_q[1:0] == 2'b11;
    control_s0.zero   = zero;
    control_s0.slot   = slot_q;
    control_s0.bank   = bank_q;
    control_s0.lane   = index_q[LANE_W-1:0];
    control_s0.symbol = SYMBOL_INDEX_W'((index_q - CORE_START) >> 2);
  end

  // The first read of a window with history goes to the row of its history
  assign rd_en   = issue;
  assign rd_slot = slot_q;
  assign rd_row  = (phase_q == PRIME && !first_q) ? PRIME_ROW : ROW_W'(index_q[INDEX_W-1:LANE_W]);

  // History of the last three samples
  control_t control_s1;
  late_t late_s1;
  logic step_s2;
  logic bank_s2;
  late_t late_s2;
  logic [SAMPLE_W-1:0] sample;
  logic [SAMPLE_W-1:0] prime_older;
  logic [SAMPLE_W-1:0] prime_newer;
  logic [SAMPLE_W-1:0] prime_sample;
  logic [2:0][SAMPLE_W-1:0] history_s2;

  assign late_s1 = '{
          start: control_s1.valid && control_s1.start,
          store: control_s1.valid && control_s1.store,
          slot: control_s1.slot,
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
      step_s2    <= control_s1.valid;
      bank_s2    <= control_s1.bank;
      late_s2    <= late_s1;
    end
  end

  assign sample = rd_data[control_s1.lane*SAMPLE_W+:SAMPLE_W];
  assign prime_older = control_s1.zero ? '0 : rd_data[PRIME_LANE*SAMPLE_W+:SAMPLE_W];
  assign prime_newer = control_s1.zero ? '0 : rd_data[(PRIME_LANE+1)*SAMPLE_W+:SAMPLE_W];
  assign prime_sample = (FIRST_IN_NEXT_ROW && !control_s1.zero) ? rd_next : sample;

  always_ff @(posedge clk) begin
    if (control_s1.valid && control_s1.start) begin
      history_s2 <= {prime_older, prime_newer, prime_sample};
    end else if (control_s1.valid) begin
      history_s2 <= {history_s2[1:0], sample};
    end
  end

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
      .in_samples(history_s2),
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
  logic store_pm;
  logic slot_pm;
  logic [SYMBOL_INDEX_W-1:0] symbol_pm;
  logic [NUM_STATES-1:0][PM_W-1:0] pm;

  assign late_acs = late_bmu[BMU_LATENCY-1];

  brd_det_acs #(
      .BACKWARD(1'b0)
  ) u_acs (
      .clk  (clk),
      .rst_n(rst_n),
      .start(late_acs.start),
      .step (bmu_valid),
      .bm   (bmu_bm),
      .pm   (pm)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_pm  <= 1'b0;
      slot_pm   <= 1'b0;
      symbol_pm <= '0;
    end else begin
      store_pm  <= late_acs.store;
      slot_pm   <= late_acs.slot;
      symbol_pm <= late_acs.symbol;
    end
  end

  // Alpha store write
  assign alpha_wr_en   = store_pm;
  assign alpha_wr_slot = slot_pm;
  assign alpha_wr_addr = symbol_pm;
  assign alpha_wr_data = pm;

endmodule
