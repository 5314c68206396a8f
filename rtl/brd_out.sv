// Output of decoded sectors. brd_out takes one sector result at a time, reads
// each output beat from the staging or the channel buffer together with the
// channel hard decisions, counts the symbols that changed, and queues the
// beats and then the status beat for the stream. Reads are issued only while
// the queue has room for their beats, so back-pressure never drops one. The
// buffer is released when the status beat is accepted.
module brd_out
  import brd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic           [          63:0] m_axis_tdata,
    output logic                            m_axis_tlast,
    output logic                            m_axis_tuser,
    input  logic                            apb_psel,
    input  logic                            apb_penable,
    input  logic                            apb_pwrite,
    input  logic           [          11:0] apb_paddr,
    input  logic           [          31:0] apb_pwdata,
    input  logic           [           3:0] apb_pstrb,
    input  logic           [           2:0] apb_pprot,
    output logic           [          31:0] apb_prdata,
    output logic                            apb_pready,
    output logic                            apb_pslverr,
    input  logic                            vnu_hd_valid,
    input  issue_cmd_t                      vnu_hd_ctx,
    input  gf_t            [         P-1:0] vnu_hd_new,
    input  logic                            term_out_valid,
    input  sector_result_t                  term_out_result,
    output logic                            out_term_ready,
    input  logic                            term_out_decode_active,
    output decode_regs_t                    out_term_regs,
    output logic                            out_in_rd_valid,
    output buf_t                            out_in_rd_buffer,
    output logic           [ CH_ADDR_W-1:0] out_in_rd_addr,
    input  gf_t            [  CH_BANKS-1:0] in_out_rd_hd,
    output logic                            out_in_release_valid,
    output buf_t                            out_in_release_buffer,
    input  logic           [NUM_CH_BUF-1:0] in_out_buffer_busy,
    output logic                            out_sched_staging_free
);

  localparam int BEAT_W = 64;
  localparam int QUEUE_DEPTH = 8;
  localparam int INFLIGHT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int READ_W = $clog2(BEATS_OUT + 1);
  localparam int LAST_BEAT = BEATS_OUT - 1;
  localparam int TAIL_SYMBOLS = K - CH_BANKS * LAST_BEAT;
  localparam int POP_W = $clog2(CH_BANKS + 1);

  // Status beat fields
  localparam int STATUS_TAG_LSB = 0;
  localparam int STATUS_ITER_LSB = 16;
  localparam int STATUS_CONVERGED = 21;
  localparam int STATUS_RETRY = 22;
  localparam int STATUS_LENGTH_ERROR = 23;
  localparam int STATUS_UNSAT_LSB = 24;
  localparam int STATUS_CHANGED_LSB = 36;

  typedef logic [READ_W-1:0] read_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic [POP_W-1:0] pop_t;
  typedef logic [CHANGED_W-1:0] changed_t;

  // Symbols of the last beat that lie below K
  function automatic logic [CH_BANKS-1:0] tail_mask();
    logic [CH_BANKS-1:0] mask;
    for (int bank = 0; bank < CH_BANKS; bank++) begin
      mask[bank] = bank < TAIL_SYMBOLS;
    end
    return mask;
  endfunction

  localparam logic [CH_BANKS-1:0] TAIL_MASK = tail_mask();

  // Sector in output
  logic sector_active;
  sector_result_t sector;
  logic staging_held;
  read_t read_beat;
  logic read_done;
  logic status_queued;
  inflight_t inflight;

  logic result_take;
  logic read_go;
  logic status_go;
  logic queue_room;
  logic stream_fire;
  logic status_fire;
  logic staging_write_pending;

  // Read pipeline
  logic read_last_r1;
  logic read_valid_r2;
  logic read_last_r2;
  gf_t [CH_BANKS-1:0] staging_data_r2;
  logic beat_valid_r3;
  logic [BEAT_W-1:0] beat_data_r3;
  logic [CH_BANKS-1:0] beat_changed_r3;
  logic count_valid_r4;
  pop_t count_r4;
  changed_t changed_count;

  logic [CH_BANKS-1:0] beat_keep;
  gf_t [CH_BANKS-1:0] beat_symbol;
  logic [CH_BANKS-1:0] beat_changed;
  pop_t beat_count;
  logic [BEAT_W-1:0] status_data;
  logic push_valid;
  logic [BEAT_W-1:0] push_data;

  // Result handshake
  // A result is taken only once the staging has written every hard decision
  // still in its pipeline, because those belong to the sector being taken.
  assign out_term_ready = !sector_active && !staging_write_pending;
  assign result_take = term_out_valid && out_term_ready;

  // Beat reads
  assign read_done = read_beat == read_t'(BEATS_OUT);
  assign queue_room = inflight < inflight_t'(QUEUE_DEPTH);
  assign read_go = sector_active && !read_done && queue_room;
  assign status_go = sector_active && read_done && !status_queued && queue_room &&
      !out_in_rd_valid && !read_valid_r2 && !beat_valid_r3 && !count_valid_r4;
  assign stream_fire = m_axis_tvalid && m_axis_tready;
  assign status_fire = stream_fire && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_active <= 1'b0;
      staging_held <= 1'b0;
      read_beat <= '0;
      status_queued <= 1'b0;
    end else begin
      if (result_take) begin
        sector_active <= 1'b1;
        staging_held <= term_out_result.from_staging;
        read_beat <= '0;
        status_queued <= 1'b0;
      end else begin
        if (status_fire) begin
          sector_active <= 1'b0;
        end
        if (read_go) begin
          read_beat <= read_beat + 1'b1;
        end
        if (out_in_rd_valid && read_last_r1) begin
          staging_held <= 1'b0;
        end
        if (status_go) begin
          status_queued <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_take) begin
      sector <= term_out_result;
    end
  end

  assign out_sched_staging_free = !staging_held;

  // Beats between the read and the stream handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if ((read_go || status_go) != stream_fire) begin
      inflight <= stream_fire ? inflight - 1'b1 : inflight + 1'b1;
    end
  end

  // Read issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_rd_valid <= 1'b0;
      read_valid_r2   <= 1'b0;
      beat_valid_r3   <= 1'b0;
      count_valid_r4  <= 1'b0;
    end else begin
      out_in_rd_valid <= read_go;
      read_valid_r2   <= out_in_rd_valid;
      beat_valid_r3   <= read_valid_r2;
      count_valid_r4  <= beat_valid_r3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      out_in_rd_buffer <= sector.buffer;
      out_in_rd_addr <= CH_ADDR_W'(read_beat);
      read_last_r1 <= read_beat == read_t'(LAST_BEAT);
    end
  end

  always_ff @(posedge clk) begin
    if (out_in_rd_valid) begin
      read_last_r2 <= read_last_r1;
    end
  end

  brd_out_staging u_staging (
      .clk          (clk),
      .rst_n        (rst_n),
      .vnu_hd_valid (vnu_hd_valid),
      .vnu_hd_ctx   (vnu_hd_ctx),
      .vnu_hd_new   (vnu_hd_new),
      .write_pending(staging_write_pending),
      .read_valid   (out_in_rd_valid),
      .read_word    (STG_ADDR_W'(out_in_rd_addr)),
      .read_data    (staging_data_r2)
  );

  // Beat forming against the channel hard decisions
  always_comb begin
    beat_keep = read_last_r2 ? TAIL_MASK : '1;
    for (int bank = 0; bank < CH_BANKS; bank++) begin
      beat_symbol[bank] = '0;
      if (beat_keep[bank]) begin
        beat_symbol[bank] = sector.from_staging ? staging_data_r2[bank] : in_out_rd_hd[bank];
      end
      beat_changed[bank] = beat_keep[bank] && beat_symbol[bank] != in_out_rd_hd[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_r2) begin
      beat_data_r3 <= beat_symbol;
      beat_changed_r3 <= beat_changed;
    end
  end

  // Changed count
  always_comb begin
    beat_count = '0;
    for (int bank = 0; bank < CH_BANKS; bank++) begin
      beat_count = beat_count + pop_t'(beat_changed_r3[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_r3) begin
      count_r4 <= beat_count;
    end
  end

  always_ff @(posedge clk) begin
    if (result_take) begin
      changed_count <= '0;
    end else if (count_valid_r4) begin
      changed_count <= changed_count + changed_t'(count_r4);
    end
  end

  // Status beat
  always_comb begin
    status_data = '0;
    status_data[STATUS_TAG_LSB+:TAG_W] = sector.tag;
    status_data[STATUS_ITER_LSB+:ITER_W] = sector.iterations;
    status_data[STATUS_CONVERGED] = sector.converged;
    status_data[STATUS_RETRY] = sector.retry;
    status_data[STATUS_LENGTH_ERROR] = sector.length_error;
    status_data[STATUS_UNSAT_LSB+:UNSAT_W] = sector.unsatisfied;
    status_data[STATUS_CHANGED_LSB+:CHANGED_W] = changed_count;
  end

  // Stream queue
  logic queue_head_valid;

  assign push_valid = beat_valid_r3 || status_go;
  assign push_data  = status_go ? status_data : beat_data_r3;

  brd_out_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .push_last (status_go),
      .head_valid(queue_head_valid),
      .head_data (m_axis_tdata),
      .head_last (m_axis_tlast),
      .head_ready(m_axis_tready)
  );

  // The reset also gates the valid, so the port is quiet from the moment
  // reset is asserted even where the queue flops have not yet seen it.
  assign m_axis_tvalid = queue_head_valid && rst_n;
  assign m_axis_tuser  = m_axis_tlast;

  // Release and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_release_valid <= 1'b0;
    end else begin
      out_in_release_valid <= status_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (status_fire) begin
      out_in_release_buffer <= sector.buffer;
    end
  end

  // Counter events
  // The counters take the status beat one cycle late, because the handshake
  // depends on m_axis_tready, which arrives late in the cycle, and a 32-bit
  // increment behind it misses the clock.
  logic count_done;
  logic count_failed;
  logic count_length_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_done <= 1'b0;
    end else begin
      count_done <= status_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (status_fire) begin
      count_failed       <= !sector.converged;
      count_length_error <= sector.length_error;
    end
  end

  brd_out_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .decode_active      (term_out_decode_active),
      .output_active      (sector_active),
      .buffer_busy        (in_out_buffer_busy),
      .status_done        (count_done),
      .status_failed      (count_failed),
      .status_length_error(count_length_error),
      .out_term_regs      (out_term_regs)
  );

endmodule
