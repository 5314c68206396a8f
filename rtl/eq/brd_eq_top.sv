// Adaptive FIR equalizer with interpolated timing recovery. ADC beats enter
// a sample window, the NCO issues interpolated beats at the loop's positions,
// and the FIR output feeds the timing detector, the zero-phase start, the
// mark search and the output realignment. The pipeline from the NCO to the
// output FIFO never stalls; the NCO issues a beat only while the FIFO has
// room for every beat in flight and the loop and LMS updates it depends on
// have landed.
module brd_eq_top
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int OUT_W = 8,
    parameter int N_TAPS = 10,
    parameter int INTERP_TAPS = 6,
    parameter int N_BITS = 36480
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // ADC samples
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [8*ADC_W-1:0]    s_axis_tdata,
    input  logic                  s_axis_tlast,
    input  logic [TAG_W-1:0]      s_axis_tuser,
    // Equalized samples
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [8*OUT_W-1:0]    m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TAG_W-1:0]      m_axis_tuser,
    // Registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [11:0]           apb_paddr,
    input  logic [31:0]           apb_pwdata,
    input  logic [3:0]            apb_pstrb,
    input  logic [2:0]            apb_pprot,
    output logic [31:0]           apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr
);

  localparam int X_W = ADC_W + 3;

  logic rst_n_sync;

  // Registers to the input framing
  brd_eq_params_t regs_in_params;
  logic regs_in_load_pending;
  logic [N_TAPS-1:0][COEF_W-1:0] regs_in_shadow;
  logic in_regs_load_taken;
  logic in_regs_read_open;
  logic in_regs_length_error;

  // Parameter slots of the reads in flight
  brd_eq_params_t [READ_SLOTS-1:0] in_units_params;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef;
  logic out_in_release;
  logic [READ_ID_W-1:0] out_in_release_read;

  // Input beats into the sample window
  logic in_nco_valid;
  logic nco_in_ready;
  logic [SAMPLES_PER_BEAT-1:0][ADC_W-1:0] in_nco_samples;
  brd_eq_in_ctrl_t in_nco_ctrl;

  // Window taps and phases to the interpolators
  logic nco_interp_valid;
  brd_eq_beat_t nco_interp_beat;
  logic [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0] nco_interp_taps;
  logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] nco_interp_phase;

  // Interpolated samples
  logic interp_fir_valid;
  brd_eq_beat_t interp_fir_beat;
  logic [SAMPLES_PER_BEAT-1:0][X_W-1:0] interp_fir_x;

  // Equalized samples to the timing detector, ZPS, mark search and output
  logic fir_units_valid;
  brd_eq_beat_t fir_units_beat;
  logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] fir_units_y;
  logic [N_TAPS-1:0][COEF_W-1:0] fir_out_coef;

  // Loop feedback into the NCO
  logic ted_nco_valid;
  logic [READ_ID_W-1:0] ted_nco_read;
  logic [BEAT_W-1:0] ted_nco_beat;
  logic signed [TE_W-1:0] ted_nco_error;
  logic zps_nco_valid;
  logic [READ_ID_W-1:0] zps_nco_read;
  logic signed [FREQ_W-1:0] zps_nco_freq;
  logic signed [PERIOD_W-1:0] zps_nco_phase;
  logic lms_nco_resolved;

  // Mark search outcome
  logic sync_units_valid;
  brd_eq_mark_t sync_units_mark;

  // Read-back values of a read
  logic zps_out_valid;
  logic [READ_ID_W-1:0] zps_out_read;
  logic signed [ANGLE_W-1:0] zps_out_phase;
  logic signed [ANGLE_W-1:0] zps_out_delta;

  // Output credit
  logic nco_out_issue;
  logic out_nco_ready;

  // Read outcome to the counters and read-back registers
  logic out_regs_done;
  logic out_regs_found;
  logic out_regs_short;
  logic out_regs_miss;
  logic [N_TAPS-1:0][COEF_W-1:0] out_regs_coef;
  logic [PERIOD_W-1:0] out_regs_period;
  logic signed [ANGLE_W-1:0] out_regs_phase;
  logic signed [ANGLE_W-1:0] out_regs_delta;

  brd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Read framing and parameter slots
  brd_eq_in #(
      .ADC_W (ADC_W),
      .N_TAPS(N_TAPS)
  ) u_in (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tuser       (s_axis_tuser),
      .regs_in_params     (regs_in_params),
      .regs_in_load_pending(regs_in_load_pending),
      .regs_in_shadow     (regs_in_shadow),
      .in_regs_load_taken (in_regs_load_taken),
      .in_regs_read_open  (in_regs_read_open),
      .in_regs_length_error(in_regs_length_error),
      .in_units_params    (in_units_params),
      .in_units_load_coef (in_units_load_coef),
      .out_in_release     (out_in_release),
      .out_in_release_read(out_in_release_read),
      .in_nco_valid       (in_nco_valid),
      .nco_in_ready       (nco_in_ready),
      .in_nco_samples     (in_nco_samples),
      .in_nco_ctrl        (in_nco_ctrl)
  );

  // Positions, window and loop filter
  brd_eq_nco #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_nco (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .in_units_params (in_units_params),
      .in_nco_valid    (in_nco_valid),
      .nco_in_ready    (nco_in_ready),
      .in_nco_samples  (in_nco_samples),
      .in_nco_ctrl     (in_nco_ctrl),
      .ted_nco_valid   (ted_nco_valid),
      .ted_nco_read    (ted_nco_read),
      .ted_nco_beat    (ted_nco_beat),
      .ted_nco_error   (ted_nco_error),
      .zps_nco_valid   (zps_nco_valid),
      .zps_nco_read    (zps_nco_read),
      .zps_nco_freq    (zps_nco_freq),
      .zps_nco_phase   (zps_nco_phase),
      .lms_nco_resolved(lms_nco_resolved),
      .out_nco_ready   (out_nco_ready),
      .nco_out_issue   (nco_out_issue),
      .nco_interp_valid(nco_interp_valid),
      .nco_interp_beat (nco_interp_beat),
      .nco_interp_taps (nco_interp_taps),
      .nco_interp_phase(nco_interp_phase)
  );

  // Polyphase interpolators
  brd_eq_interp #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_interp (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .nco_interp_valid(nco_interp_valid),
      .nco_interp_beat (nco_interp_beat),
      .nco_interp_taps (nco_interp_taps),
      .nco_interp_phase(nco_interp_phase),
      .interp_fir_valid(interp_fir_valid),
      .interp_fir_beat (interp_fir_beat),
      .interp_fir_x    (interp_fir_x)
  );

  // FIR, LMS and timing detector
  brd_eq_core #(
      .ADC_W (ADC_W),
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(N_BITS)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .in_units_params   (in_units_params),
      .in_units_load_coef(in_units_load_coef),
      .interp_fir_valid  (interp_fir_valid),
      .interp_fir_beat   (interp_fir_beat),
      .interp_fir_x      (interp_fir_x),
      .fir_units_valid   (fir_units_valid),
      .fir_units_beat    (fir_units_beat),
      .fir_units_y       (fir_units_y),
      .fir_out_coef      (fir_out_coef),
      .sync_units_valid  (sync_units_valid),
      .sync_units_mark   (sync_units_mark),
      .ted_nco_valid     (ted_nco_valid),
      .ted_nco_read      (ted_nco_read),
      .ted_nco_beat      (ted_nco_beat),
      .ted_nco_error     (ted_nco_error),
      .lms_nco_resolved  (lms_nco_resolved)
  );

  // Zero-phase start
  brd_eq_zps #(
      .OUT_W(OUT_W)
  ) u_zps (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .in_units_params(in_units_params),
      .fir_units_valid(fir_units_valid),
      .fir_units_beat (fir_units_beat),
      .fir_units_y    (fir_units_y),
      .zps_nco_valid  (zps_nco_valid),
      .zps_nco_read   (zps_nco_read),
      .zps_nco_freq   (zps_nco_freq),
      .zps_nco_phase  (zps_nco_phase),
      .zps_out_valid  (zps_out_valid),
      .zps_out_read   (zps_out_read),
      .zps_out_phase  (zps_out_phase),
      .zps_out_delta  (zps_out_delta)
  );

  // Mark correlation
  brd_eq_sync #(
      .OUT_W(OUT_W)
  ) u_sync (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .in_units_params (in_units_params),
      .fir_units_valid (fir_units_valid),
      .fir_units_beat  (fir_units_beat),
      .fir_units_y     (fir_units_y),
      .sync_units_valid(sync_units_valid),
      .sync_units_mark (sync_units_mark)
  );

  // Delay, realignment, FIFO and framing
  brd_eq_out #(
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(N_BITS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .in_units_params      (in_units_params),
      .fir_units_valid      (fir_units_valid),
      .fir_units_beat       (fir_units_beat),
      .fir_units_y          (fir_units_y),
      .fir_out_coef         (fir_out_coef),
      .sync_units_valid     (sync_units_valid),
      .sync_units_mark      (sync_units_mark),
      .zps_out_valid        (zps_out_valid),
      .zps_out_read         (zps_out_read),
      .zps_out_phase        (zps_out_phase),
      .zps_out_delta        (zps_out_delta),
      .nco_out_issue        (nco_out_issue),
      .out_nco_ready        (out_nco_ready),
      .out_in_release       (out_in_release),
      .out_in_release_read  (out_in_release_read),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .out_regs_done        (out_regs_done),
      .out_regs_found       (out_regs_found),
      .out_regs_short       (out_regs_short),
      .out_regs_miss        (out_regs_miss),
      .out_regs_coef        (out_regs_coef),
      .out_regs_period      (out_regs_period),
      .out_regs_phase       (out_regs_phase),
      .out_regs_delta       (out_regs_delta)
  );

  // Registers, counters and read-back
  brd_eq_regs #(
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(N_BITS)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .regs_in_params       (regs_in_params),
      .regs_in_load_pending (regs_in_load_pending),
      .regs_in_shadow       (regs_in_shadow),
      .in_regs_load_taken   (in_regs_load_taken),
      .in_regs_read_open    (in_regs_read_open),
      .in_regs_length_error (in_regs_length_error),
      .out_regs_done        (out_regs_done),
      .out_regs_found       (out_regs_found),
      .out_regs_short       (out_regs_short),
      .out_regs_miss        (out_regs_miss),
      .out_regs_coef        (out_regs_coef),
      .out_regs_period      (out_regs_period),
      .out_regs_phase       (out_regs_phase),
      .out_regs_delta       (out_regs_delta)
  );

endmodule
