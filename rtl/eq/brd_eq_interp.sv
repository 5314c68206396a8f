// Polyphase interpolators, one a lane. The coefficients of each lane's phase
// are read from the constant table and multiplied with its taps in the first
// stage, and the second stage sums, rounds and saturates. End tokens pass
// through with the beats, in order.
module brd_eq_interp
  import brd_eq_pkg::*;
  import brd_eq_interp_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int INTERP_TAPS = 6
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              nco_interp_valid,
    input  brd_eq_beat_t                                                      nco_interp_beat,
    input  logic         [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0]   nco_interp_taps,
    input  logic         [SAMPLES_PER_BEAT-1:0][    PHASE_W-1:0]              nco_interp_phase,
    output logic                                                              interp_fir_valid,
    output brd_eq_beat_t                                                      interp_fir_beat,
    output logic         [SAMPLES_PER_BEAT-1:0][  ADC_W+2:0]                  interp_fir_x
);

  localparam int X_W = ADC_W + 3;
  localparam int TABLE_SET = interp_set(INTERP_TAPS);
  localparam int PRODUCT_W = H_W + ADC_W;
  localparam int SUM_W = PRODUCT_W + $clog2(INTERP_TAPS) + 1;
  localparam int ROUND_SHIFT = 5;
  localparam int X_MAX = (1 << (X_W - 1)) - 1;
  localparam int X_MIN = -(1 << (X_W - 1));

  logic valid_x1;
  brd_eq_beat_t beat_x1;
  logic signed [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][PRODUCT_W-1:0] product_x1;

  // X1: coefficient lookup and products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x1 <= 1'b0;
      interp_fir_valid <= 1'b0;
    end else begin
      valid_x1 <= nco_interp_valid;
      interp_fir_valid <= valid_x1;
    end
  end

  always_ff @(posedge clk) begin
    if (nco_interp_valid) begin
      for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
        for (int tap = 0; tap < INTERP_TAPS; tap++) begin
          logic signed [H_W-1:0] coef;
          logic signed [ADC_W-1:0] sample;
          coef = INTERP_H[TABLE_SET][nco_interp_phase[lane]][tap];
          sample = nco_interp_taps[lane][tap];
          product_x1[lane][tap] <= PRODUCT_W'(coef * sample);
        end
      end
      beat_x1 <= nco_interp_beat;
    end
  end

  // X2: sum, round to two bits below the ADC LSB, saturate
  always_ff @(posedge clk) begin
    if (valid_x1) begin
      for (int lane = 0; lane < SAMPLES_PER_BEAT; lane++) begin
        logic signed [SUM_W-1:0] sum;
        logic signed [SUM_W-1:0] scaled;
        sum = SUM_W'(1 << (ROUND_SHIFT - 1));
        for (int tap = 0; tap < INTERP_TAPS; tap++) begin
          sum = sum + SUM_W'($signed(product_x1[lane][tap]));
        end
        scaled = sum >>> ROUND_SHIFT;
        if (scaled > SUM_W'(X_MAX)) begin
          interp_fir_x[lane] <= X_W'(X_MAX);
        end else if (scaled < SUM_W'(X_MIN)) begin
          interp_fir_x[lane] <= X_W'(X_MIN);
        end else begin
          interp_fir_x[lane] <= X_W'(scaled);
        end
      end
      interp_fir_beat <= beat_x1;
    end
  end

endmodule
