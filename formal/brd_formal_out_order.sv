// Sector order proof of brd_out
module brd_formal_out_order
  import brd_pkg::*;
(
    input logic                            clk,
    input logic                            m_axis_tready,
    input logic                            apb_psel,
    input logic                            apb_penable,
    input logic                            apb_pwrite,
    input logic           [          11:0] apb_paddr,
    input logic           [          31:0] apb_pwdata,
    input logic           [           3:0] apb_pstrb,
    input logic                            vnu_hd_valid,
    input issue_cmd_t                      vnu_hd_ctx,
    input gf_t            [         P-1:0] vnu_hd_new,
    input logic                            term_out_valid,
    input sector_result_t                  term_out_result,
    input logic                            term_out_decode_active,
    input gf_t            [  CH_BANKS-1:0] in_out_rd_hd,
    input logic           [NUM_CH_BUF-1:0] in_out_buffer_busy
);

  localparam int STATUS_LENGTH_ERROR = 23;

  // Reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic m_axis_tvalid;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;
  logic m_axis_tuser;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic out_term_ready;
  decode_regs_t out_term_regs;
  logic out_in_rd_valid;
  buf_t out_in_rd_buffer;
  logic [CH_ADDR_W-1:0] out_in_rd_addr;
  logic out_in_release_valid;
  buf_t out_in_release_buffer;
  logic out_sched_staging_free;

  brd_out u_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .apb_pprot             ('0),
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

  // Result source rule: a result offered is held until it is taken
  logic held_valid;
  sector_result_t held_result;

  always_ff @(posedge clk) begin
    held_valid  <= rst_n && term_out_valid && !out_term_ready;
    held_result <= term_out_result;
  end

  m_result_held :
  assume property (@(posedge clk)
      !(rst_n && held_valid) || (term_out_valid && term_out_result == held_result));

  // No hard-decision beat while a result is offered, proved by term_order
  // with the decoder model, whose beats sched_contract proves on brd_sched
  m_result_quiet :
  assume property (@(posedge clk) !(rst_n && term_out_valid) || !vnu_hd_valid);

  // The result in output and its beats
  logic result_take;
  logic status_fire;
  logic data_fire;
  logic in_output;
  logic taken_tag;
  logic taken_length_error;
  buf_t taken_buffer;
  logic [1:0] data_beats;
  logic release_due;
  buf_t release_expected;

  assign result_take = rst_n && term_out_valid && out_term_ready;
  assign status_fire = rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign data_fire   = rst_n && m_axis_tvalid && m_axis_tready && !m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_output <= 1'b0;
      data_beats <= '0;
      release_due <= 1'b0;
      release_expected <= '0;
    end else begin
      if (result_take) begin
        in_output <= 1'b1;
      end else if (status_fire) begin
        in_output <= 1'b0;
      end
      if (status_fire) begin
        data_beats <= '0;
      end else if (data_fire && data_beats != '1) begin
        data_beats <= data_beats + 2'd1;
      end
      release_due <= status_fire;
      release_expected <= taken_buffer;
    end
    if (result_take) begin
      taken_tag <= term_out_result.tag[0];
      taken_length_error <= term_out_result.length_error;
      taken_buffer <= term_out_result.buffer;
    end
  end

  // Units never read a tag, so every bit takes the path of bit 0 and a free
  // bit 0 shows any sector lost, repeated or swapped
  a_take_one_at_a_time :
  assert property (@(posedge clk) !result_take || !in_output);

  a_status_has_result :
  assert property (@(posedge clk) !status_fire || in_output);

  a_beat_has_result :
  assert property (@(posedge clk) !(rst_n && m_axis_tvalid) || in_output);

  a_status_tag :
  assert property (@(posedge clk) !status_fire || m_axis_tdata[0] == taken_tag);

  a_status_length_error :
  assert property (@(posedge clk)
      !status_fire || m_axis_tdata[STATUS_LENGTH_ERROR] == taken_length_error);

  a_status_after_data :
  assert property (@(posedge clk) !status_fire || data_beats == 2'(BEATS_OUT));

  a_data_before_status :
  assert property (@(posedge clk) !data_fire || data_beats < 2'(BEATS_OUT));

  a_release_after_status :
  assert property (@(posedge clk)
      !rst_n || (out_in_release_valid == release_due &&
                 (!release_due || out_in_release_buffer == release_expected)));

  a_status_marked :
  assert property (@(posedge clk) !(rst_n && m_axis_tvalid) || m_axis_tuser == m_axis_tlast);

  // From the take of a result to the release of its buffer in at most
  // OUTPUT_BOUND cycles, unless the output was held
  localparam int OUTPUT_BOUND = 10;
  localparam int AGE_W = 5;

  logic held_back;
  logic [AGE_W-1:0] output_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_back  <= 1'b0;
      output_age <= '0;
    end else if (result_take) begin
      held_back  <= 1'b0;
      output_age <= '0;
    end else begin
      if (!m_axis_tready) held_back <= 1'b1;
      if (output_age != '1) output_age <= output_age + AGE_W'(1);
    end
  end

  a_output_bound :
  assert property (@(posedge clk)
      !(rst_n && (in_output || release_due) && !held_back) || int'(output_age) <= OUTPUT_BOUND);

  // Releases one at a time, as ingest_order assumes
  logic release_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= out_in_release_valid;
    end
  end

  a_release_apart :
  assert property (@(posedge clk) !(rst_n && out_in_release_valid) || !release_q);

  // With the output never held, the status beat of a result leaves at most
  // OFFER_TO_STATUS cycles after the result is offered, which is the cycle of
  // the stop decision in brd_term, and the staging is free again at most
  // TAKE_TO_STAGING cycles after the take
  localparam int OFFER_TO_TAKE = 9;
  localparam int OFFER_TO_STATUS = 17;
  localparam int TAKE_TO_STAGING = 2;

  logic ever_held;
  logic offer_open;
  logic [AGE_W-1:0] offer_age;
  logic [AGE_W-1:0] sector_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ever_held <= 1'b0;
      offer_open <= 1'b0;
      offer_age <= '0;
      sector_age <= '0;
    end else begin
      if (m_axis_tvalid && !m_axis_tready) ever_held <= 1'b1;
      if (result_take) begin
        offer_open <= 1'b0;
      end else if (term_out_valid) begin
        offer_open <= 1'b1;
      end
      if (term_out_valid && !offer_open) begin
        offer_age <= AGE_W'(1);
      end else if (offer_age != '1) begin
        offer_age <= offer_age + AGE_W'(1);
      end
      if (result_take) begin
        sector_age <= offer_open ? offer_age + AGE_W'(1) : AGE_W'(1);
      end else if (sector_age != '1) begin
        sector_age <= sector_age + AGE_W'(1);
      end
    end
  end

  a_offer_to_take :
  assert property (@(posedge clk)
      !(rst_n && !ever_held && term_out_valid && offer_open) || int'(offer_age) < OFFER_TO_TAKE);

  a_offer_to_status :
  assert property (@(posedge clk)
      !(rst_n && !ever_held && in_output) || int'(sector_age) < OFFER_TO_STATUS);

  a_staging_bound :
  assert property (@(posedge clk)
      !(rst_n && !ever_held && !out_sched_staging_free) || int'(output_age) < TAKE_TO_STAGING);

  // Reachability
  logic second_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_result <= 1'b0;
    end else if (status_fire) begin
      second_result <= 1'b1;
    end
  end

  c_second_status :
  cover property (@(posedge clk) status_fire && second_result && !held_back);

  c_status_held :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && m_axis_tlast && !m_axis_tready);

  c_status_never_held :
  cover property (@(posedge clk) status_fire && second_result && !ever_held);

endmodule
