// Assertions and cover points of brd_in: input stream, framing, buffer owners
module brd_in_checker
  import brd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [         191:0]                s_axis_tdata,
    input logic                                 s_axis_tlast,
    input logic [          15:0]                s_axis_tuser,
    input logic                                 mem_in_rd_valid,
    input buf_t                                 mem_in_rd_buffer,
    input logic [  CH_BANKS-1:0]                mem_in_rd_bank_en,
    input logic [  CH_BANKS-1:0][CH_ADDR_W-1:0] mem_in_rd_addr,
    input logic                                 out_in_rd_valid,
    input buf_t                                 out_in_rd_buffer,
    input logic [ CH_ADDR_W-1:0]                out_in_rd_addr,
    input logic                                 out_in_release_valid,
    input buf_t                                 out_in_release_buffer,
    input logic [NUM_CH_BUF-1:0]                in_out_buffer_busy,
    input logic                                 in_term_load_valid,
    input buf_t                                 in_term_load_buffer,
    input logic                                 in_term_load_first,
    input logic                                 in_term_ready_valid,
    input buf_t                                 in_term_ready_buffer,
    input tag_t                                 in_term_ready_tag,
    input logic                                 in_term_ready_length_error,
    // Internal state
    input logic [NUM_CH_BUF-1:0]                write_valid_s1,
    input logic                                 fill_active,
    input logic                                 load_active,
    input logic [ BEAT_IN_W-1:0]                beat_count
);

  logic ingest_fire;
  logic [NUM_CH_BUF-1:0] buffer_loaded;
  int sector_beats;

  assign ingest_fire = s_axis_tvalid && s_axis_tready;

  // Input stream rules, held by the source
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $error("input beat changed or withdrawn while held");

  // No beat in reset
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) fill_active |-> !s_axis_tready)
  else $error("s_axis_tready high during the erasure fill");

  // Ingest, decode and output on different buffers
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_valid_s1))
  else $error("ingest writes to several buffers at once (%b)", write_valid_s1);

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_in_rd_valid |-> !write_valid_s1[mem_in_rd_buffer])
  else $error("ingest and decoder both on buffer %0d", mem_in_rd_buffer);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_rd_valid |-> !write_valid_s1[out_in_rd_buffer])
  else $error("ingest and output both on buffer %0d", out_in_rd_buffer);

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_in_rd_valid && out_in_rd_valid |-> mem_in_rd_buffer != out_in_rd_buffer)
  else $error("decoder and output both on buffer %0d", out_in_rd_buffer);

  // Every beat written to the buffer it loads, read addresses in range
  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_load_valid |-> int'(in_term_load_buffer) < NUM_CH_BUF &&
      write_valid_s1[in_term_load_buffer])
  else $error("beat of buffer %0d not written there (%b)", in_term_load_buffer, write_valid_s1);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_rd_valid |-> int'(out_in_rd_addr) < CH_DEPTH)
  else $error("output read address %0d out of range", out_in_rd_addr);

  logic mem_addr_bad;

  always_comb begin
    mem_addr_bad = 1'b0;
    for (int bank = 0; bank < CH_BANKS; bank++) begin
      if (mem_in_rd_bank_en[bank] && int'(mem_in_rd_addr[bank]) >= CH_DEPTH) mem_addr_bad = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) mem_in_rd_valid |-> !mem_addr_bad)
  else $error("decoder read address out of range");

  // Reads only of loaded buffers, releases only of buffers in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_loaded <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        if (in_term_ready_valid && in_term_ready_buffer == buf_t'(buffer)) begin
          buffer_loaded[buffer] <= 1'b1;
        end else if (out_in_release_valid && out_in_release_buffer == buf_t'(buffer)) begin
          buffer_loaded[buffer] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_in_rd_valid |-> buffer_loaded[mem_in_rd_buffer])
  else $error("decoder read of buffer %0d before it was loaded", mem_in_rd_buffer);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_rd_valid |-> buffer_loaded[out_in_rd_buffer])
  else $error("output read of buffer %0d before it was loaded", out_in_rd_buffer);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_release_valid |-> in_out_buffer_busy[out_in_release_buffer])
  else $error("release of buffer %0d, which is not in use", out_in_release_buffer);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_load_valid |-> in_out_buffer_busy[in_term_load_buffer])
  else $error("beat loaded into buffer %0d, which is not marked in use", in_term_load_buffer);

  // Beats of each sector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_beats <= 0;
    end else if (in_term_load_valid) begin
      sector_beats <= in_term_load_first ? 1 : sector_beats + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_load_valid && !in_term_load_first |-> sector_beats < BEATS_IN)
  else $error("more than %0d beats in one sector", BEATS_IN);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_ready_valid && !in_term_ready_length_error |-> sector_beats == BEATS_IN)
  else $error("sector reported without a length error after %0d beats", sector_beats);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_ready_valid && sector_beats != BEATS_IN |-> in_term_ready_length_error)
  else $error("short sector of %0d beats reported without a length error", sector_beats);

  // Sector reports in input order, each to a buffer released since its last
  // report, as the order proofs state them
  typedef struct packed {
    tag_t tag;
    logic length_error;
  } framed_t;

  framed_t framed_queue[$];
  buf_t release_queue[$];
  tag_t framed_tag;
  int framed_beats;
  logic report_checked;
  logic report_order_ok;
  logic release_checked;
  logic release_order_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framed_queue.delete();
      release_queue.delete();
      framed_beats <= 0;
      report_checked <= 1'b0;
      report_order_ok <= 1'b1;
      release_checked <= 1'b0;
      release_order_ok <= 1'b1;
    end else begin
      report_checked  <= 1'b0;
      release_checked <= 1'b0;
      if (ingest_fire) begin
        tag_t tag;
        tag = (framed_beats == 0) ? s_axis_tuser : framed_tag;
        if (framed_beats == 0) framed_tag <= s_axis_tuser;
        if (s_axis_tlast || framed_beats == BEATS_IN - 1) begin
          framed_queue.push_back('{tag: tag, length_error: framed_beats != BEATS_IN - 1 ||
                                  !s_axis_tlast});
          framed_beats <= 0;
        end else begin
          framed_beats <= framed_beats + 1;
        end
      end
      if (in_term_ready_valid) begin
        report_checked <= 1'b1;
        if (framed_queue.size() == 0) begin
          report_order_ok <= 1'b0;
        end else begin
          framed_t expected;
          expected = framed_queue.pop_front();
          report_order_ok <= expected.tag == in_term_ready_tag &&
              expected.length_error == in_term_ready_length_error;
        end
        release_queue.push_back(in_term_ready_buffer);
      end
      if (out_in_release_valid) begin
        release_checked <= 1'b1;
        release_order_ok <= release_queue.size() != 0 &&
            release_queue.pop_front() == out_in_release_buffer;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) report_checked |-> report_order_ok)
  else $error("sector report out of input order, or with a wrong tag or length error");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_ready_valid |-> !buffer_loaded[in_term_ready_buffer])
  else $error("sector reported into buffer %0d before its release", in_term_ready_buffer);

  assert property (@(posedge clk) disable iff (!rst_n) release_checked |-> release_order_ok)
  else $error("buffer %0d released out of report order", out_in_release_buffer);

  assert property (@(posedge clk) disable iff (!rst_n) out_in_release_valid |=> !out_in_release_valid)
  else $error("releases in consecutive cycles");

  // Framing cases
  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_fire && s_axis_tlast && beat_count != BEAT_IN_W'(BEATS_IN - 1));

  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_fire && !s_axis_tlast && beat_count == BEAT_IN_W'(BEATS_IN - 1));

  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready && !load_active && !fill_active);

  cover property (@(posedge clk) disable iff (!rst_n) fill_active && s_axis_tvalid);

endmodule
