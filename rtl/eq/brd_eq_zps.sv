// Zero-phase start. We correlate the FIR output of windows A and B with the
// quarter-rate tone, turn each pair of sums into an angle with a CORDIC of one
// iteration a stage, and from the two angles of a read form the frequency and
// phase errors. Both windows share the pipeline, and the angle of window A
// waits in a register for window B of the same read, which always follows it.
module brd_eq_zps
  import brd_eq_pkg::*;
#(
    parameter int OUT_W = 8
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_params_t [      READ_SLOTS-1:0]               in_units_params,
    input  logic                                                fir_units_valid,
    input  brd_eq_beat_t                                        fir_units_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SAMPLES_PER_BEAT-1:0][   OUT_W-1:0] fir_units_y,
    output logic                                                zps_nco_valid,
    output logic           [       READ_ID_W-1:0]               zps_nco_read,
    output logic signed    [          FREQ_W-1:0]               zps_nco_freq,
    output logic signed    [        PERIOD_W-1:0]               zps_nco_phase,
    output logic                                                zps_out_valid,
    output logic           [       READ_ID_W-1:0]               zps_out_read,
    output logic signed    [         ANGLE_W-1:0]               zps_out_phase,
    output logic signed    [         ANGLE_W-1:0]               zps_out_delta
);

  localparam int PAIR_W = OUT_W + 1;
  localparam int TERM_W = OUT_W + 2;
  localparam int SUM_W = TERM_W + $clog2(ZPS_BEATS_MAX);
  localparam int ROT_W = OUT_W + 10;
  localparam int GUARD = 2;
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int NEG_DELTA_W = ANGLE_W + 1;
  localparam int NEG_PHASE_W = QUARTER_W + 1;
  localparam int FREQ_SHIFT_TOP = 15;
  localparam int PHASE_SHIFT = 10;
  localparam logic [ANGLE_W-1:0] ANGLE_QUARTER = ANGLE_W'(1024);
  localparam logic [ANGLE_W-1:0] ANGLE_THREE_QUARTERS = ANGLE_W'(3072);
  localparam logic [ANGLE_W-1:0] ANGLE_HALF = ANGLE_W'(2048);

  typedef logic [ANGLE_W-1:0] angle_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  // Arctangent of 2^-s in units of 1/4,096 of a turn
  localparam angle_t ATAN_TABLE[CORDIC_STEPS] = '{
      angle_t'(512),
      angle_t'(302),
      angle_t'(160),
      angle_t'(81),
      angle_t'(41),
      angle_t'(20),
      angle_t'(10),
      angle_t'(5),
      angle_t'(3),
      angle_t'(1)
  };

  if (SUM_W + GUARD > ROT_W) begin : gen_width
    $error("tone sums do not fit the CORDIC width");
  end

  // Window position of a beat
  /* verilator lint_off UNUSEDSIGNAL */
  brd_eq_params_t beat_params;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_W-1:0] window_base;

  assign beat_params = in_units_params[fir_units_beat.read];
  assign window_base = fir_units_beat.zps_b ?
      BEAT_W'(beat_params.zps_start) + (BEAT_W'(1) << beat_params.zps_gap_log2) :
      BEAT_W'(beat_params.zps_start);

  // Stage 1, sample pairs and window edges
  logic valid_s1;
  logic window_b_s1;
  logic [READ_ID_W-1:0] read_s1;
  logic [2:0] gap_log2_s1;
  logic [4:0] beats_s1;
  logic [BEAT_W-1:0] offset_s1;
  logic signed [PAIR_W-1:0] even_pair_s1[2];
  logic signed [PAIR_W-1:0] odd_pair_s1[2];
  logic in_window;

  assign in_window = fir_units_valid && !fir_units_beat.end_token &&
      (fir_units_beat.zps_a || fir_units_beat.zps_b);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_window;
    end
  end

  always_ff @(posedge clk) begin
    if (in_window) begin
      window_b_s1 <= fir_units_beat.zps_b;
      read_s1 <= fir_units_beat.read;
      gap_log2_s1 <= beat_params.zps_gap_log2;
      beats_s1 <= beat_params.zps_beats;
      offset_s1 <= fir_units_beat.beat - window_base;
      even_pair_s1[0] <= PAIR_W'(signed'(fir_units_y[0])) - PAIR_W'(signed'(fir_units_y[2]));
      even_pair_s1[1] <= PAIR_W'(signed'(fir_units_y[4])) - PAIR_W'(signed'(fir_units_y[6]));
      odd_pair_s1[0] <= PAIR_W'(signed'(fir_units_y[3])) - PAIR_W'(signed'(fir_units_y[1]));
      odd_pair_s1[1] <= PAIR_W'(signed'(fir_units_y[7])) - PAIR_W'(signed'(fir_units_y[5]));
    end
  end

  // Stage 2, tone terms of the beat
  logic valid_s2;
  logic window_b_s2;
  logic first_s2;
  logic last_s2;
  logic [READ_ID_W-1:0] read_s2;
  logic [2:0] gap_log2_s2;
  logic signed [TERM_W-1:0] term_i_s2;
  logic signed [TERM_W-1:0] term_q_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      window_b_s2 <= window_b_s1;
      first_s2 <= offset_s1 == '0;
      last_s2 <= offset_s1 == BEAT_W'(beats_s1) - 1'b1;
      read_s2 <= read_s1;
      gap_log2_s2 <= gap_log2_s1;
      term_i_s2 <= TERM_W'(even_pair_s1[0]) + TERM_W'(even_pair_s1[1]);
      term_q_s2 <= TERM_W'(odd_pair_s1[0]) + TERM_W'(odd_pair_s1[1]);
    end
  end

  // Stage 3, window sums
  logic launch_s3;
  logic window_b_s3;
  logic [READ_ID_W-1:0] read_s3;
  logic [2:0] gap_log2_s3;
  logic signed [SUM_W-1:0] sum_i_s3;
  logic signed [SUM_W-1:0] sum_q_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_s3 <= 1'b0;
    end else begin
      launch_s3 <= valid_s2 && last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      window_b_s3 <= window_b_s2;
      read_s3 <= read_s2;
      gap_log2_s3 <= gap_log2_s2;
      sum_i_s3 <= (first_s2 ? '0 : sum_i_s3) + SUM_W'(term_i_s2);
      sum_q_s3 <= (first_s2 ? '0 : sum_q_s3) + SUM_W'(term_q_s2);
    end
  end

  // Stage 4, rotation into the right half-plane
  logic signed [ROT_W-1:0] scaled_i;
  logic signed [ROT_W-1:0] scaled_q;

  assign scaled_i = ROT_W'(sum_i_s3) <<< GUARD;
  assign scaled_q = ROT_W'(sum_q_s3) <<< GUARD;

  logic [CORDIC_STEPS:0] valid_rot;
  logic [CORDIC_STEPS:0] window_b_rot;
  logic [READ_ID_W-1:0] read_rot[CORDIC_STEPS+1];
  logic [2:0] gap_log2_rot[CORDIC_STEPS+1];
  rot_t x_rot[CORDIC_STEPS+1];
  rot_t y_rot[CORDIC_STEPS+1];
  angle_t z_rot[CORDIC_STEPS+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_rot <= '0;
    end else begin
      valid_rot <= {valid_rot[CORDIC_STEPS-1:0], launch_s3};
    end
  end

  always_ff @(posedge clk) begin
    if (launch_s3) begin
      window_b_rot[0] <= window_b_s3;
      read_rot[0] <= read_s3;
      gap_log2_rot[0] <= gap_log2_s3;
      if (!sum_i_s3[SUM_W-1]) begin
        x_rot[0] <= scaled_i;
        y_rot[0] <= scaled_q;
        z_rot[0] <= '0;
      end else if (!sum_q_s3[SUM_W-1]) begin
        x_rot[0] <= scaled_q;
        y_rot[0] <= -scaled_i;
        z_rot[0] <= ANGLE_QUARTER;
      end else begin
        x_rot[0] <= -scaled_q;
        y_rot[0] <= scaled_i;
        z_rot[0] <= ANGLE_THREE_QUARTERS;
      end
    end
  end

  // Stages 5 to 14, one CORDIC iteration each
  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : gen_step
    always_ff @(posedge clk) begin
      if (valid_rot[step]) begin
        window_b_rot[step+1] <= window_b_rot[step];
        read_rot[step+1] <= read_rot[step];
        gap_log2_rot[step+1] <= gap_log2_rot[step];
        if (!y_rot[step][ROT_W-1]) begin
          x_rot[step+1] <= x_rot[step] + (y_rot[step] >>> step);
          y_rot[step+1] <= y_rot[step] - (x_rot[step] >>> step);
          z_rot[step+1] <= z_rot[step] + ATAN_TABLE[step];
        end else begin
          x_rot[step+1] <= x_rot[step] - (y_rot[step] >>> step);
          y_rot[step+1] <= y_rot[step] + (x_rot[step] >>> step);
          z_rot[step+1] <= z_rot[step] - ATAN_TABLE[step];
        end
      end
    end
  end

  // The x and y of the last iteration are never read; only the angle is.
  angle_t theta;
  logic theta_valid;
  logic theta_window_b;

  assign theta = z_rot[CORDIC_STEPS];
  assign theta_valid = valid_rot[CORDIC_STEPS];
  assign theta_window_b = window_b_rot[CORDIC_STEPS];

  // Angle of window A
  angle_t theta_a;

  always_ff @(posedge clk) begin
    if (theta_valid && !theta_window_b) begin
      theta_a <= theta;
    end
  end

  // Stage 15, frequency and phase errors
  // We form -delta and -phase directly, so that dT and dP need no negation.
  // Both negations overflow at one value (delta = -2,048 and phase = 0 of a
  // 10-bit quarter), which the selects below catch.
  angle_t delta;
  angle_t neg_delta_wrap;
  logic [QUARTER_W-1:0] phase_offset;
  logic [QUARTER_W-1:0] neg_phase_offset;
  logic signed [NEG_DELTA_W-1:0] neg_delta;
  logic signed [NEG_PHASE_W-1:0] neg_phase;
  logic signed [ANGLE_W-1:0] phase;
  logic result_valid;

  assign result_valid = theta_valid && theta_window_b;
  assign delta = theta - theta_a;
  assign neg_delta_wrap = theta_a - theta;
  assign phase_offset = QUARTER_W'((theta << 1) - theta_a);
  assign neg_phase_offset = QUARTER_W'(theta_a - (theta << 1));
  assign neg_delta = (delta == ANGLE_HALF) ? NEG_DELTA_W'(ANGLE_HALF) :
      NEG_DELTA_W'(signed'(neg_delta_wrap));
  assign neg_phase = (phase_offset == '0) ? NEG_PHASE_W'(1 << (QUARTER_W - 1)) :
      NEG_PHASE_W'(signed'({~neg_phase_offset[QUARTER_W-1], neg_phase_offset[QUARTER_W-2:0]}));
  assign phase = ANGLE_W'(signed'({~phase_offset[QUARTER_W-1], phase_offset[QUARTER_W-2:0]}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zps_nco_valid <= 1'b0;
      zps_out_valid <= 1'b0;
    end else begin
      zps_nco_valid <= result_valid;
      zps_out_valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      zps_nco_read <= read_rot[CORDIC_STEPS];
      zps_out_read <= read_rot[CORDIC_STEPS];
      zps_nco_freq <= FREQ_W'(neg_delta) <<< (FREQ_SHIFT_TOP - 32'(gap_log2_rot[CORDIC_STEPS]));
      zps_nco_phase <= PERIOD_W'(neg_phase) <<< PHASE_SHIFT;
      zps_out_phase <= phase;
      zps_out_delta <= delta;
    end
  end

endmodule
