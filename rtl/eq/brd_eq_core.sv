// FIR, timing detector and LMS of the equalizer
module brd_eq_core
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int OUT_W = 8,
    parameter int N_TAPS = 10,
    parameter int N_BITS = 36480,
    localparam int X_W = ADC_W + 3
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  brd_eq_params_t [      READ_SLOTS-1:0]                         in_units_params,
    input  logic           [      READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef,
    input  logic                                                          interp_fir_valid,
    input  brd_eq_beat_t                                                  interp_fir_beat,
    input  logic           [SAMPLES_PER_BEAT-1:0][       X_W-1:0]         interp_fir_x,
    output logic                                                          fir_units_valid,
    output brd_eq_beat_t                                                  fir_units_beat,
    output logic           [SAMPLES_PER_BEAT-1:0][     OUT_W-1:0]         fir_units_y,
    output logic           [          N_TAPS-1:0][    COEF_W-1:0]         fir_out_coef,
    input  logic                                                          sync_units_valid,
    input  brd_eq_mark_t                                                  sync_units_mark,
    output logic                                                          ted_nco_valid,
    output logic           [       READ_ID_W-1:0]                         ted_nco_read,
    output logic           [          BEAT_W-1:0]                         ted_nco_beat,
    output logic signed    [            TE_W-1:0]                         ted_nco_error,
    output logic                                                          lms_nco_resolved
);

  // Coefficients into the FIR
  logic [N_TAPS-1:0][COEF_W-1:0] lms_fir_coef;

  // Samples of each beat, beside its output
  logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] fir_ted_x;

  // Decided beats to the LMS
  logic ted_lms_valid;
  logic [GLOBAL_W-1:0] ted_lms_global;
  logic ted_lms_first;
  logic ted_lms_update;
  logic [MU_W-1:0] ted_lms_mu;
  logic [SAMPLES_PER_BEAT-1:0][1:0] ted_lms_sign;
  logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] ted_lms_x;

  brd_eq_fir #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS)
  ) u_fir (
      .clk             (clk),
      .rst_n           (rst_n),
      .interp_fir_valid(interp_fir_valid),
      .interp_fir_beat (interp_fir_beat),
      .interp_fir_x    (interp_fir_x),
      .lms_fir_coef    (lms_fir_coef),
      .fir_units_valid (fir_units_valid),
      .fir_units_beat  (fir_units_beat),
      .fir_units_y     (fir_units_y),
      .fir_ted_x       (fir_ted_x),
      .fir_out_coef    (fir_out_coef)
  );

  brd_eq_ted #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_BITS(N_BITS)
  ) u_ted (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_units_params (in_units_params),
      .fir_units_valid (fir_units_valid),
      .fir_units_beat  (fir_units_beat),
      .fir_units_y     (fir_units_y),
      .fir_ted_x       (fir_ted_x),
      .sync_units_valid(sync_units_valid),
      .sync_units_mark (sync_units_mark),
      .ted_nco_valid   (ted_nco_valid),
      .ted_nco_read    (ted_nco_read),
      .ted_nco_beat    (ted_nco_beat),
      .ted_nco_error   (ted_nco_error),
      .ted_lms_valid   (ted_lms_valid),
      .ted_lms_global  (ted_lms_global),
      .ted_lms_first   (ted_lms_first),
      .ted_lms_update  (ted_lms_update),
      .ted_lms_mu      (ted_lms_mu),
      .ted_lms_sign    (ted_lms_sign),
      .ted_lms_x       (ted_lms_x)
  );

  brd_eq_lms #(
      .ADC_W (ADC_W),
      .N_TAPS(N_TAPS)
  ) u_lms (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_units_params   (in_units_params),
      .in_units_load_coef(in_units_load_coef),
      .interp_fir_valid  (interp_fir_valid),
      .interp_fir_beat   (interp_fir_beat),
      .lms_fir_coef      (lms_fir_coef),
      .ted_lms_valid     (ted_lms_valid),
      .ted_lms_global    (ted_lms_global),
      .ted_lms_first     (ted_lms_first),
      .ted_lms_update    (ted_lms_update),
      .ted_lms_mu        (ted_lms_mu),
      .ted_lms_sign      (ted_lms_sign),
      .ted_lms_x         (ted_lms_x),
      .lms_nco_resolved  (lms_nco_resolved)
  );

endmodule
