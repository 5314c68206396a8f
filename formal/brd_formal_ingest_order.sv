// Sector order proof of brd_in
module brd_formal_ingest_order
  import brd_pkg::*;
(
    input logic         clk,
    input logic         s_axis_tvalid,
    input logic [191:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic [ 15:0] s_axis_tuser,
    input logic         choose_release
);

  typedef logic [BEAT_IN_W-1:0] beat_t;
  typedef logic [1:0] count_t;

  // Reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic s_axis_tready;
  ch_sym_t [CH_BANKS-1:0] in_mem_rd_data;
  gf_t [CH_BANKS-1:0] in_out_rd_hd;
  logic out_in_release_valid;
  buf_t out_in_release_buffer;
  logic [NUM_CH_BUF-1:0] in_out_buffer_busy;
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

  brd_in u_in (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tlast              (s_axis_tlast),
      .s_axis_tuser              (s_axis_tuser),
      .mem_in_rd_valid           (1'b0),
      .mem_in_rd_buffer          ('0),
      .mem_in_rd_bank_en         ('0),
      .mem_in_rd_addr            ('0),
      .in_mem_rd_data            (in_mem_rd_data),
      .out_in_rd_valid           (1'b0),
      .out_in_rd_buffer          ('0),
      .out_in_rd_addr            ('0),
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

  // Input stream rule: a beat offered is held until it is taken
  logic held_valid;
  logic [191:0] held_data;
  logic held_last;
  logic [15:0] held_user;

  always_ff @(posedge clk) begin
    held_valid <= rst_n && s_axis_tvalid && !s_axis_tready;
    held_data  <= s_axis_tdata;
    held_last  <= s_axis_tlast;
    held_user  <= s_axis_tuser;
  end

  m_input_held :
  assume property (@(posedge clk)
      !(rst_n && held_valid) ||
      (s_axis_tvalid && s_axis_tdata == held_data && s_axis_tlast == held_last &&
       s_axis_tuser == held_user));

  // Sector framing of the input stream
  logic  input_fire;
  logic  in_sector;
  beat_t input_beats;
  logic  sector_first;
  logic  sector_close;
  logic  sector_short;

  assign input_fire   = rst_n && s_axis_tvalid && s_axis_tready;
  assign sector_first = input_fire && !in_sector;
  assign sector_close = input_fire && (s_axis_tlast || input_beats == beat_t'(BEATS_IN - 1));
  assign sector_short = s_axis_tlast && input_beats != beat_t'(BEATS_IN - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sector   <= 1'b0;
      input_beats <= '0;
    end else if (input_fire) begin
      in_sector   <= !sector_close;
      input_beats <= sector_close ? '0 : input_beats + beat_t'(1);
    end
  end

  // Framed sectors not yet reported, at most the one loading and the one
  // being completed
  logic [1:0] framed_tag;
  logic [1:0] framed_length_error;
  logic [1:0] framed_closed;
  logic framed_read;
  logic framed_write;
  count_t framed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_read  <= 1'b0;
      framed_write <= 1'b0;
      framed_count <= '0;
    end else begin
      if (sector_first) framed_write <= !framed_write;
      if (in_term_ready_valid) framed_read <= !framed_read;
      framed_count <= framed_count + count_t'(sector_first) - count_t'(in_term_ready_valid);
    end
    if (sector_first) begin
      framed_tag[framed_write] <= s_axis_tuser[0];
      framed_closed[framed_write] <= 1'b0;
    end
    if (sector_close) begin
      framed_length_error[sector_first ? framed_write : !framed_write] <= sector_short ||
          !s_axis_tlast;
      framed_closed[sector_first?framed_write : !framed_write] <= 1'b1;
    end
  end

  // Releases in load order, one at a time, only of a buffer reported loaded
  buf_t [NUM_CH_BUF-1:0] loaded_order;
  count_t loaded_count;
  buf_t loaded_read;
  buf_t loaded_write;
  buf_t expect_buffer;
  logic [NUM_CH_BUF-1:0] held;
  logic release_go;
  logic release_q;
  buf_t release_buffer_q;

  assign release_go = rst_n && choose_release && loaded_count != '0 && !release_q;
  assign out_in_release_valid = release_q;
  assign out_in_release_buffer = release_buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_count <= '0;
      loaded_read <= '0;
      loaded_write <= '0;
      expect_buffer <= '0;
      held <= '0;
      release_q <= 1'b0;
      release_buffer_q <= '0;
    end else begin
      loaded_count <= loaded_count + count_t'(in_term_ready_valid) - count_t'(release_go);
      if (in_term_ready_valid) begin
        loaded_write <= (loaded_write == buf_t'(NUM_CH_BUF - 1)) ? '0 : loaded_write + buf_t'(1);
        expect_buffer <= (expect_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 : expect_buffer + buf_t'(1);
      end
      if (release_go) begin
        loaded_read <= (loaded_read == buf_t'(NUM_CH_BUF - 1)) ? '0 : loaded_read + buf_t'(1);
      end
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        if (in_term_ready_valid && in_term_ready_buffer == buf_t'(buffer)) begin
          held[buffer] <= 1'b1;
        end else if (release_q && release_buffer_q == buf_t'(buffer)) begin
          held[buffer] <= 1'b0;
        end
      end
      release_q <= release_go;
      release_buffer_q <= loaded_order[loaded_read];
    end
    if (in_term_ready_valid) loaded_order[loaded_write] <= in_term_ready_buffer;
  end

  // Every report is the oldest framed sector, complete, in a free buffer, and
  // the buffers go in turn
  logic report_held;

  always_comb begin
    report_held = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (in_term_ready_buffer == buf_t'(buffer)) report_held = held[buffer];
    end
  end

  a_report_has_sector :
  assert property (@(posedge clk)
      !(rst_n && in_term_ready_valid) || (framed_count != '0 && framed_closed[framed_read]));

  // The unit never reads a tag, so every bit takes the path of bit 0 and a
  // free bit 0 shows any sector lost, repeated or swapped
  a_report_tag :
  assert property (@(posedge clk)
      !(rst_n && in_term_ready_valid) || in_term_ready_tag[0] == framed_tag[framed_read]);

  a_report_length_error :
  assert property (@(posedge clk)
      !(rst_n && in_term_ready_valid) ||
      in_term_ready_length_error == framed_length_error[framed_read]);

  a_report_buffer_turn :
  assert property (@(posedge clk)
      !(rst_n && in_term_ready_valid) || in_term_ready_buffer == expect_buffer);

  a_report_buffer_free :
  assert property (@(posedge clk) !(rst_n && in_term_ready_valid) || !report_held);

  a_framed_bound :
  assert property (@(posedge clk) !rst_n || framed_count <= 2'd2);

  // Induction lemmas: the framing of brd_in against the wrapper's, the
  // sector waiting in the fill or the report pipeline, and the buffers in use
  function automatic buf_t buffer_add(input buf_t buffer, input int step);
    return buf_t'((int'(buffer) + step) % NUM_CH_BUF);
  endfunction

  function automatic logic [NUM_CH_BUF-1:0] buffer_mask(input buf_t buffer);
    logic [NUM_CH_BUF-1:0] mask;
    for (int index = 0; index < NUM_CH_BUF; index++) mask[index] = buffer == buf_t'(index);
    return mask;
  endfunction

  logic pending_fill;
  logic pending_close;
  logic pending_report;
  logic [NUM_CH_BUF-1:0] current_mask;
  logic [NUM_CH_BUF-1:0] held_expected;
  int held_count;
  buf_t oldest_held;

  assign pending_fill = u_in.fill_active;
  assign pending_close = u_in.close_valid_s1;
  assign pending_report = in_term_ready_valid;

  always_comb begin
    current_mask = '0;
    if (u_in.load_active) current_mask |= buffer_mask(u_in.load_buffer);
    if (pending_close) current_mask |= buffer_mask(u_in.close_buffer_s1);
    if (pending_report) current_mask |= buffer_mask(in_term_ready_buffer);
    held_count = 0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) held_count += int'(held[buffer]);
    oldest_held = buffer_add(expect_buffer, NUM_CH_BUF - held_count);
    held_expected = '0;
    for (int step = 0; step < NUM_CH_BUF; step++) begin
      if (step < held_count) held_expected |= buffer_mask(buffer_add(oldest_held, step));
    end
  end

  a_lemma_framing :
  assert property (@(posedge clk)
      !rst_n || (in_sector == (u_in.load_active && !u_in.fill_active) &&
                 (!u_in.fill_active || u_in.load_active) &&
                 (in_sector ? input_beats == u_in.beat_count : input_beats == '0) &&
                 (u_in.load_active || u_in.beat_count == '0)));

  a_lemma_pending :
  assert property (@(posedge clk)
      !rst_n || (!(pending_close && pending_report) &&
                 int'(framed_count) == int'(u_in.load_active) + int'(pending_close) +
                     int'(pending_report) &&
                 framed_count[0] == (framed_read ^ framed_write)));

  a_lemma_loading :
  assert property (@(posedge clk)
      !(rst_n && in_sector) || (!framed_closed[!framed_write] &&
                                framed_tag[!framed_write] == u_in.sector_tag[0]));

  a_lemma_fill :
  assert property (@(posedge clk)
      !(rst_n && pending_fill) || (framed_closed[!framed_write] && framed_length_error[!framed_write] &&
                                   framed_tag[!framed_write] == u_in.sector_tag[0]));

  a_lemma_close :
  assert property (@(posedge clk)
      !(rst_n && pending_close) ||
      (framed_closed[framed_read] &&
       framed_length_error[framed_read] == u_in.close_length_error_s1 &&
       framed_tag[framed_read] == u_in.close_tag_s1[0]));

  a_lemma_turn :
  assert property (@(posedge clk)
      !rst_n || (int'(expect_buffer) < NUM_CH_BUF && int'(u_in.load_buffer) < NUM_CH_BUF &&
                 (!pending_close || u_in.close_buffer_s1 == expect_buffer) &&
                 u_in.load_buffer == ((pending_close || pending_report) ?
                     buffer_add(expect_buffer, 1) : expect_buffer)));

  a_lemma_busy :
  assert property (@(posedge clk)
      !rst_n || (u_in.buffer_busy == (held | current_mask) && (held & current_mask) == '0));

  a_lemma_held :
  assert property (@(posedge clk)
      !rst_n || (held == held_expected && held_count == int'(loaded_count) + int'(release_q) &&
                 (!release_q || release_buffer_q == oldest_held) &&
                 int'(loaded_read) < NUM_CH_BUF &&
                 loaded_write == buffer_add(loaded_read, int'(loaded_count))));

  for (genvar step = 0; step < NUM_CH_BUF; step++) begin : gen_order
    a_lemma_order :
    assert property (@(posedge clk)
        !(rst_n && step < int'(loaded_count)) ||
        loaded_order[buffer_add(loaded_read, step)] ==
            buffer_add(oldest_held, int'(release_q) + step));
  end

  // Reachability: a fourth report, an input idle inside a sector, an early
  // and a missing tlast
  c_fourth_report :
  cover property (@(posedge clk) rst_n && in_term_ready_valid && expect_buffer == '0 && held != '0);

  c_input_idle :
  cover property (@(posedge clk) rst_n && in_sector && !s_axis_tvalid && s_axis_tready);

  c_early_tlast :
  cover property (@(posedge clk) sector_close && sector_short);

  c_missing_tlast :
  cover property (@(posedge clk) sector_close && !s_axis_tlast);

endmodule
