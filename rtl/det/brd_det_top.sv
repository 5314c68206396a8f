// Noise-predictive soft-output detector. brd_det_in cuts each sector into
// windows of W bits and writes their samples into the sample slots of E
// engines in turn. Each engine runs a forward and a backward max-log-MAP pass
// over its windows and leaves the symbol reliabilities in an output slot, and
// brd_det_out merges the windows back into sector order.
module brd_det_top
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32,
    parameter int E = 8,
    parameter int N_BITS = 36480
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    input  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] s_axis_tdata,
    input  logic                                 s_axis_tlast,
    input  logic [                    TAG_W-1:0] s_axis_tuser,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic [               OUT_DATA_W-1:0] m_axis_tdata,
    output logic                                 m_axis_tlast,
    output logic [                    TAG_W-1:0] m_axis_tuser,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [                         11:0] apb_paddr,
    input  logic [                         31:0] apb_pwdata,
    input  logic [                          3:0] apb_pstrb,
    input  logic [                          2:0] apb_pprot,
    output logic [                         31:0] apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr
);

  // Elaboration checks
  if (SAMPLE_W < 6 || SAMPLE_W > 8) begin : gen_sample_w
    $error("SAMPLE_W %0d outside 6 to 8", SAMPLE_W);
  end
  if (E < 2 || E > 8) begin : gen_engines
    $error("E %0d outside 2 to 8", E);
  end
  if (W % SAMPLES_PER_BEAT != 0 || A % 4 != 0 || N_BITS % SAMPLES_PER_BEAT != 0) begin : gen_multiples
    $error("W and N_BITS must be multiples of 8 and A a multiple of 4");
  end
  if (A < 4 || W < pre_samples(A) + SAMPLES_PER_BEAT * post_rows(A)) begin : gen_overlap
    $error("W %0d too short for acquisition %0d", W, A);
  end
  if (W / SAMPLES_PER_BEAT >= 2 ** BEATS_W || A >= 2 ** POST_W || slot_rows(W, A) > 2 ** ROW_W) begin : gen_fields
    $error("W %0d or A %0d too large for the window records", W, A);
  end

  logic rst_sync_n;

  // Slicer to engines
  logic [E-1:0] in_engine_wr_en;
  logic [E-1:0] in_engine_wr_slot;
  logic [E-1:0][ROW_W-1:0] in_engine_wr_row;
  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] in_engine_wr_data;
  logic [E-1:0] in_engine_open;
  logic [E-1:0] in_engine_open_slot;
  brd_det_open_t in_engine_open_info;
  logic [E-1:0] in_engine_close;
  logic [E-1:0] in_engine_close_slot;
  brd_det_close_t [E-1:0] in_engine_close_info;
  logic [E-1:0][1:0] engine_in_release;

  // Engines to merge
  logic [E-1:0][1:0] engine_out_ready;
  brd_det_window_t [E-1:0][1:0] engine_out_window;
  logic [E-1:0] out_engine_rd_en;
  logic out_engine_rd_slot;
  logic [BEATS_W-1:0] out_engine_rd_beat;
  logic [E-1:0][PAIR_W-1:0] engine_out_rd_data;
  logic [E-1:0] out_engine_rd_done;

  // Register file
  brd_det_params_t regs_engine_params[2];
  logic regs_in_active_bank;
  logic in_regs_open;
  logic in_regs_open_bank;
  logic in_regs_sector_done;
  logic in_regs_length_error;
  logic in_regs_busy;
  logic out_regs_window_done;
  logic out_regs_window_bank;

  // Reset release
  brd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // Ingest and window slicer
  brd_det_in #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A),
      .E       (E),
      .N_BITS  (N_BITS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tlast        (s_axis_tlast),
      .s_axis_tuser        (s_axis_tuser),
      .regs_in_active_bank (regs_in_active_bank),
      .in_regs_open        (in_regs_open),
      .in_regs_open_bank   (in_regs_open_bank),
      .in_regs_sector_done (in_regs_sector_done),
      .in_regs_length_error(in_regs_length_error),
      .in_regs_busy        (in_regs_busy),
      .in_engine_wr_en     (in_engine_wr_en),
      .in_engine_wr_slot   (in_engine_wr_slot),
      .in_engine_wr_row    (in_engine_wr_row),
      .in_engine_wr_data   (in_engine_wr_data),
      .in_engine_open      (in_engine_open),
      .in_engine_open_slot (in_engine_open_slot),
      .in_engine_open_info (in_engine_open_info),
      .in_engine_close     (in_engine_close),
      .in_engine_close_slot(in_engine_close_slot),
      .in_engine_close_info(in_engine_close_info),
      .engine_in_release   (engine_in_release)
  );

  // Engines
  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    brd_det_engine #(
        .SAMPLE_W(SAMPLE_W),
        .W       (W),
        .A       (A)
    ) u_engine (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .in_engine_wr_en     (in_engine_wr_en[engine]),
        .in_engine_wr_slot   (in_engine_wr_slot[engine]),
        .in_engine_wr_row    (in_engine_wr_row[engine]),
        .in_engine_wr_data   (in_engine_wr_data),
        .in_engine_open      (in_engine_open[engine]),
        .in_engine_open_slot (in_engine_open_slot[engine]),
        .in_engine_open_info (in_engine_open_info),
        .in_engine_close     (in_engine_close[engine]),
        .in_engine_close_slot(in_engine_close_slot[engine]),
        .in_engine_close_info(in_engine_close_info[engine]),
        .engine_in_release   (engine_in_release[engine]),
        .regs_engine_params  (regs_engine_params),
        .engine_out_ready    (engine_out_ready[engine]),
        .engine_out_window   (engine_out_window[engine]),
        .out_engine_rd_en    (out_engine_rd_en[engine]),
        .out_engine_rd_slot  (out_engine_rd_slot),
        .out_engine_rd_beat  (out_engine_rd_beat),
        .engine_out_rd_data  (engine_out_rd_data[engine]),
        .out_engine_rd_done  (out_engine_rd_done[engine])
    );
  end

  // In-order merge
  brd_det_out #(
      .E(E)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .engine_out_ready    (engine_out_ready),
      .engine_out_window   (engine_out_window),
      .out_engine_rd_en    (out_engine_rd_en),
      .out_engine_rd_slot  (out_engine_rd_slot),
      .out_engine_rd_beat  (out_engine_rd_beat),
      .engine_out_rd_data  (engine_out_rd_data),
      .out_engine_rd_done  (out_engine_rd_done),
      .out_regs_window_done(out_regs_window_done),
      .out_regs_window_bank(out_regs_window_bank),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tuser        (m_axis_tuser)
  );

  // Registers and parameter banks
  brd_det_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .in_regs_open        (in_regs_open),
      .in_regs_open_bank   (in_regs_open_bank),
      .in_regs_sector_done (in_regs_sector_done),
      .in_regs_length_error(in_regs_length_error),
      .in_regs_busy        (in_regs_busy),
      .out_regs_window_done(out_regs_window_done),
      .out_regs_window_bank(out_regs_window_bank),
      .regs_in_active_bank (regs_in_active_bank),
      .regs_engine_params  (regs_engine_params)
  );

endmodule
