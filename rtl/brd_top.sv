// Layered non-binary LDPC decoder over GF(16). Sectors stream in through
// brd_in, are decoded by the fixed-latency loop brd_mem, brd_vnu and brd_cnu
// under brd_sched, and leave through brd_out once brd_term has taken the stop
// decision. See doc/units.rst for the contracts between the units.
module brd_top
  import brd_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [191:0] s_axis_tdata,
    input  logic         s_axis_tlast,
    input  logic [ 15:0] s_axis_tuser,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [ 63:0] m_axis_tdata,
    output logic         m_axis_tlast,
    output logic         m_axis_tuser,
    input  logic         apb_psel,
    input  logic         apb_penable,
    input  logic         apb_pwrite,
    input  logic [ 11:0] apb_paddr,
    input  logic [ 31:0] apb_pwdata,
    input  logic [  3:0] apb_pstrb,
    input  logic [  2:0] apb_pprot,
    output logic [ 31:0] apb_prdata,
    output logic         apb_pready,
    output logic         apb_pslverr
);

  // Elaboration checks
  if (ROUND_TRIP % 2 != 1) begin : gen_round_trip_odd
    $error("round trip %0d must be odd", ROUND_TRIP);
  end
  if (Z == 304 && ROUND_TRIP > ROUND_TRIP_MAX) begin : gen_round_trip_max
    $error("round trip %0d above %0d", ROUND_TRIP, ROUND_TRIP_MAX);
  end
  if (Z % P != 0 || NB_COLS % 2 != 0) begin : gen_sizes
    $error("Z must be a multiple of P and NB_COLS even");
  end

  logic rst_sync_n;

  // Scheduler
  logic sched_cmd_valid;
  issue_cmd_t sched_cmd;
  logic sched_term_iter_done;

  // Memory
  logic mem_in_rd_valid;
  buf_t mem_in_rd_buffer;
  logic [CH_BANKS-1:0] mem_in_rd_bank_en;
  logic [CH_BANKS-1:0][CH_ADDR_W-1:0] mem_in_rd_addr;
  ch_sym_t [CH_BANKS-1:0] in_mem_rd_data;
  logic mem_vnu_valid;
  issue_cmd_t mem_vnu_cmd;
  app_word_t [P-1:0] mem_vnu_app;
  gf_t [P-1:0] mem_vnu_ch_hd;
  logic mem_cnu_state_valid;
  row_state_t [P-1:0] mem_cnu_state;
  logic mem_sched_retire_valid;
  seq_t mem_sched_retire_seq;
  layer_t mem_sched_retire_layer;
  group_t mem_sched_retire_group;
  col_t mem_sched_retire_column;

  // Check node
  logic cnu_vnu_old_valid;
  c2v_t [P-1:0] cnu_vnu_old;
  logic cnu_vnu_new_valid;
  issue_cmd_t cnu_vnu_new_ctx;
  c2v_t [P-1:0] cnu_vnu_new;
  logic cnu_mem_state_valid;
  layer_t cnu_mem_state_layer;
  group_t cnu_mem_state_group;
  row_state_t [P-1:0] cnu_mem_state;

  // Variable node
  logic vnu_cnu_valid;
  issue_cmd_t vnu_cnu_cmd;
  v2c_t [P-1:0] vnu_cnu_list;
  logic vnu_mem_valid;
  issue_cmd_t vnu_mem_ctx;
  app_word_t [P-1:0] vnu_mem_app;
  logic vnu_hd_valid;
  issue_cmd_t vnu_hd_ctx;
  gf_t [P-1:0] vnu_hd_old;
  gf_t [P-1:0] vnu_hd_new;

  // Termination
  logic term_sched_start;
  buf_t term_sched_buffer;
  logic term_sched_continue;
  logic term_sched_stop;
  logic term_vnu_start;
  msg_t term_vnu_offset;
  logic term_out_valid;
  sector_result_t term_out_result;
  logic term_out_decode_active;

  // Ingest
  logic in_term_load_valid;
  buf_t in_term_load_buffer;
  logic in_term_load_first;
  col_t in_term_load_column;
  row_t in_term_load_offset;
  gf_t [1:0] in_term_load_hd;
  logic in_term_ready_valid;
  buf_t in_term_ready_buffer;
  tag_t in_term_ready_tag;
  logic in_term_ready_length_error;
  gf_t [CH_BANKS-1:0] in_out_rd_hd;
  logic [NUM_CH_BUF-1:0] in_out_buffer_busy;

  // Output
  logic out_term_ready;
  decode_regs_t out_term_regs;
  logic out_in_rd_valid;
  buf_t out_in_rd_buffer;
  logic [CH_ADDR_W-1:0] out_in_rd_addr;
  logic out_in_release_valid;
  buf_t out_in_release_buffer;
  logic out_sched_staging_free;

  brd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  brd_in u_in (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tlast              (s_axis_tlast),
      .s_axis_tuser              (s_axis_tuser),
      .mem_in_rd_valid           (mem_in_rd_valid),
      .mem_in_rd_buffer          (mem_in_rd_buffer),
      .mem_in_rd_bank_en         (mem_in_rd_bank_en),
      .mem_in_rd_addr            (mem_in_rd_addr),
      .in_mem_rd_data            (in_mem_rd_data),
      .out_in_rd_valid           (out_in_rd_valid),
      .out_in_rd_buffer          (out_in_rd_buffer),
      .out_in_rd_addr            (out_in_rd_addr),
      .in_out_rd_hd              (in_out_rd_hd),
      .out_in_release_valid      (out_in_release_valid),
      .out_in_release_buffer     (out_in_release_buffer),
      .in_out_buffer_busy        (in_out_buffer_busy),
      .in_term_load_valid        (in_term_load_valid),
      .in_term_load_buffer       (in_term_load_buffer),
      .in_term_load_first        (in_term_load_first),
      .in_term_load_column       (in_term_load_column),
      .in_term_load_offset       (in_term_load_offset),
      .in_term_load_hd           (in_term_load_hd),
      .in_term_ready_valid       (in_term_ready_valid),
      .in_term_ready_buffer      (in_term_ready_buffer),
      .in_term_ready_tag         (in_term_ready_tag),
      .in_term_ready_length_error(in_term_ready_length_error)
  );

  brd_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .term_sched_start       (term_sched_start),
      .term_sched_buffer      (term_sched_buffer),
      .term_sched_continue    (term_sched_continue),
      .term_sched_stop        (term_sched_stop),
      .sched_term_iter_done   (sched_term_iter_done),
      .mem_sched_retire_valid (mem_sched_retire_valid),
      .mem_sched_retire_seq   (mem_sched_retire_seq),
      .mem_sched_retire_layer (mem_sched_retire_layer),
      .mem_sched_retire_group (mem_sched_retire_group),
      .mem_sched_retire_column(mem_sched_retire_column),
      .out_sched_staging_free (out_sched_staging_free),
      .sched_cmd_valid        (sched_cmd_valid),
      .sched_cmd              (sched_cmd)
  );

  brd_mem u_mem (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .sched_cmd_valid        (sched_cmd_valid),
      .sched_cmd              (sched_cmd),
      .mem_in_rd_valid        (mem_in_rd_valid),
      .mem_in_rd_buffer       (mem_in_rd_buffer),
      .mem_in_rd_bank_en      (mem_in_rd_bank_en),
      .mem_in_rd_addr         (mem_in_rd_addr),
      .in_mem_rd_data         (in_mem_rd_data),
      .mem_vnu_valid          (mem_vnu_valid),
      .mem_vnu_cmd            (mem_vnu_cmd),
      .mem_vnu_app            (mem_vnu_app),
      .mem_vnu_ch_hd          (mem_vnu_ch_hd),
      .mem_cnu_state_valid    (mem_cnu_state_valid),
      .mem_cnu_state          (mem_cnu_state),
      .cnu_mem_state_valid    (cnu_mem_state_valid),
      .cnu_mem_state_layer    (cnu_mem_state_layer),
      .cnu_mem_state_group    (cnu_mem_state_group),
      .cnu_mem_state          (cnu_mem_state),
      .vnu_mem_valid          (vnu_mem_valid),
      .vnu_mem_ctx            (vnu_mem_ctx),
      .vnu_mem_app            (vnu_mem_app),
      .mem_sched_retire_valid (mem_sched_retire_valid),
      .mem_sched_retire_seq   (mem_sched_retire_seq),
      .mem_sched_retire_layer (mem_sched_retire_layer),
      .mem_sched_retire_group (mem_sched_retire_group),
      .mem_sched_retire_column(mem_sched_retire_column)
  );

  brd_vnu u_vnu (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .term_vnu_start   (term_vnu_start),
      .term_vnu_offset  (term_vnu_offset),
      .mem_vnu_valid    (mem_vnu_valid),
      .mem_vnu_cmd      (mem_vnu_cmd),
      .mem_vnu_app      (mem_vnu_app),
      .mem_vnu_ch_hd    (mem_vnu_ch_hd),
      .cnu_vnu_old_valid(cnu_vnu_old_valid),
      .cnu_vnu_old      (cnu_vnu_old),
      .vnu_cnu_valid    (vnu_cnu_valid),
      .vnu_cnu_cmd      (vnu_cnu_cmd),
      .vnu_cnu_list     (vnu_cnu_list),
      .cnu_vnu_new_valid(cnu_vnu_new_valid),
      .cnu_vnu_new_ctx  (cnu_vnu_new_ctx),
      .cnu_vnu_new      (cnu_vnu_new),
      .vnu_mem_valid    (vnu_mem_valid),
      .vnu_mem_ctx      (vnu_mem_ctx),
      .vnu_mem_app      (vnu_mem_app),
      .vnu_hd_valid     (vnu_hd_valid),
      .vnu_hd_ctx       (vnu_hd_ctx),
      .vnu_hd_old       (vnu_hd_old),
      .vnu_hd_new       (vnu_hd_new)
  );

  brd_cnu u_cnu (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_cmd_valid    (sched_cmd_valid),
      .sched_cmd          (sched_cmd),
      .mem_cnu_state_valid(mem_cnu_state_valid),
      .mem_cnu_state      (mem_cnu_state),
      .cnu_vnu_old_valid  (cnu_vnu_old_valid),
      .cnu_vnu_old        (cnu_vnu_old),
      .vnu_cnu_valid      (vnu_cnu_valid),
      .vnu_cnu_cmd        (vnu_cnu_cmd),
      .vnu_cnu_list       (vnu_cnu_list),
      .cnu_vnu_new_valid  (cnu_vnu_new_valid),
      .cnu_vnu_new_ctx    (cnu_vnu_new_ctx),
      .cnu_vnu_new        (cnu_vnu_new),
      .cnu_mem_state_valid(cnu_mem_state_valid),
      .cnu_mem_state_layer(cnu_mem_state_layer),
      .cnu_mem_state_group(cnu_mem_state_group),
      .cnu_mem_state      (cnu_mem_state)
  );

  brd_term u_term (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .in_term_load_valid        (in_term_load_valid),
      .in_term_load_buffer       (in_term_load_buffer),
      .in_term_load_first        (in_term_load_first),
      .in_term_load_column       (in_term_load_column),
      .in_term_load_offset       (in_term_load_offset),
      .in_term_load_hd           (in_term_load_hd),
      .in_term_ready_valid       (in_term_ready_valid),
      .in_term_ready_buffer      (in_term_ready_buffer),
      .in_term_ready_tag         (in_term_ready_tag),
      .in_term_ready_length_error(in_term_ready_length_error),
      .vnu_hd_valid              (vnu_hd_valid),
      .vnu_hd_ctx                (vnu_hd_ctx),
      .vnu_hd_old                (vnu_hd_old),
      .vnu_hd_new                (vnu_hd_new),
      .out_term_regs             (out_term_regs),
      .term_sched_start          (term_sched_start),
      .term_sched_buffer         (term_sched_buffer),
      .sched_term_iter_done      (sched_term_iter_done),
      .term_sched_continue       (term_sched_continue),
      .term_sched_stop           (term_sched_stop),
      .term_vnu_start            (term_vnu_start),
      .term_vnu_offset           (term_vnu_offset),
      .term_out_valid            (term_out_valid),
      .term_out_result           (term_out_result),
      .out_term_ready            (out_term_ready),
      .term_out_decode_active    (term_out_decode_active)
  );

  brd_out u_out (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .vnu_hd_valid          (vnu_hd_valid),
      .vnu_hd_ctx            (vnu_hd_ctx),
      .vnu_hd_new            (vnu_hd_new),
      .term_out_valid        (term_out_valid),
      .term_out_result       (term_out_result),
      .out_term_ready        (out_term_ready),
      .term_out_decode_active(term_out_decode_active),
      .out_term_regs         (out_term_regs),
      .out_in_rd_valid       (out_in_rd_valid),
      .out_in_rd_buffer      (out_in_rd_buffer),
      .out_in_rd_addr        (out_in_rd_addr),
      .in_out_rd_hd          (in_out_rd_hd),
      .out_in_release_valid  (out_in_release_valid),
      .out_in_release_buffer (out_in_release_buffer),
      .in_out_buffer_busy    (in_out_buffer_busy),
      .out_sched_staging_free(out_sched_staging_free)
  );

endmodule
