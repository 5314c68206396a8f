// Window record and sample slot proofs of brd_det_in with free slot
// releases by the engines
module brd_formal_det_in
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic                                       clk,
    input logic                                       s_axis_tvalid,
    input logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0]       s_axis_tdata,
    input logic                                       s_axis_tlast,
    input logic [                    TAG_W-1:0]       s_axis_tuser,
    input logic                                       regs_in_active_bank,
    input logic [                        E-1:0][1:0] engine_in_release
);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic s_axis_tready;
  logic in_regs_open;
  logic in_regs_open_bank;
  logic in_regs_sector_done;
  logic in_regs_length_error;
  logic in_regs_busy;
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

  brd_det_in #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A),
      .E       (E),
      .N_BITS  (N_BITS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  // Input held until taken
  logic s_held_q;

  brd_formal_det_source u_source (
      .clk          (clk),
      .started      (started),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_held_q     (s_held_q)
  );

`ifdef BRD_FORMAL_DET_WINDOWS
  // Reference framing of the input stream. Windows are numbered across
  // sectors, and window g lives in engine g mod E, slot (g div E) mod 2.
  localparam int CORE_BEATS = W / SAMPLES_PER_BEAT;
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int NUM_WINDOWS = (N_BITS + W - 1) / W;
  localparam int POST_ROWS = post_rows(A);
  localparam int PRE_ROWS = pre_samples(A) / SAMPLES_PER_BEAT;
  localparam int PRE_START = CORE_BEATS - PRE_ROWS;
  localparam int ENGINE_W = (E > 1) ? $clog2(E) : 1;

  typedef logic [7:0] count_t;

  logic accept;
  logic sector_open_q;
  count_t sector_beat_q;
  count_t offset_q;
  count_t index_q;
  logic [TAG_W-1:0] sector_tag_q;
  logic sector_bank_q;
  logic [ENGINE_W:0] window_q;

  logic beat_end;
  logic beat_opens;
  logic [TAG_W-1:0] beat_tag;
  logic beat_bank;
  logic [ENGINE_W:0] core_window;
  logic [ENGINE_W:0] post_window;
  logic post_closes;
  logic post_writes;
  logic pre_writes;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign beat_end = s_axis_tlast || sector_beat_q == count_t'(SECTOR_BEATS - 1);
  assign beat_opens = offset_q == '0;
  assign beat_tag = sector_open_q ? sector_tag_q : s_axis_tuser;
  assign beat_bank = sector_open_q ? sector_bank_q : regs_in_active_bank;
  assign core_window = beat_opens ? window_q : window_q - 1'b1;
  assign post_window = core_window - 1'b1;
  assign post_writes = index_q != '0 && offset_q < count_t'(POST_ROWS);
  assign post_closes = post_writes && (offset_q == count_t'(POST_ROWS - 1) || beat_end);
  assign pre_writes = index_q != count_t'(NUM_WINDOWS - 1) && offset_q >= count_t'(PRE_START);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_open_q <= 1'b0;
      sector_beat_q <= '0;
      offset_q <= '0;
      index_q <= '0;
      window_q <= '0;
    end else if (accept) begin
      sector_tag_q <= beat_tag;
      sector_bank_q <= beat_bank;
      window_q <= window_q + beat_opens;
      if (beat_end) begin
        sector_open_q <= 1'b0;
        sector_beat_q <= '0;
        offset_q <= '0;
        index_q <= '0;
      end else begin
        sector_open_q <= 1'b1;
        sector_beat_q <= sector_beat_q + 1'b1;
        offset_q <= (offset_q == count_t'(CORE_BEATS - 1)) ? '0 : offset_q + 1'b1;
        index_q <= index_q + count_t'(offset_q == count_t'(CORE_BEATS - 1));
      end
    end
  end

  function automatic logic [ENGINE_W-1:0] engine_of(input logic [ENGINE_W:0] window);
    return ENGINE_W'(window % E);
  endfunction

  function automatic logic slot_of(input logic [ENGINE_W:0] window);
    return 1'((window / E) % 2);
  endfunction

  // Writes, opens and closes the engines should see in the next cycle
  logic [E-1:0] write_q;
  logic [E-1:0] write_slot_q;
  logic [E-1:0][ROW_W-1:0] write_row_q;
  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] write_data_q;
  logic [E-1:0] open_q;
  logic [E-1:0] open_slot_q;
  brd_det_open_t open_info_q;
  logic [E-1:0] close_q;
  logic [E-1:0] close_slot_q;
  brd_det_close_t [E-1:0] close_info_q;

  always_ff @(posedge clk) begin
    write_q <= '0;
    open_q  <= '0;
    close_q <= '0;
    if (rst_n && accept) begin
      write_data_q <= s_axis_tdata;
      write_q[engine_of(core_window)] <= 1'b1;
      write_slot_q[engine_of(core_window)] <= slot_of(core_window);
      write_row_q[engine_of(core_window)] <= ROW_W'(PRE_ROWS + offset_q);
      if (post_writes) begin
        write_q[engine_of(post_window)] <= 1'b1;
        write_slot_q[engine_of(post_window)] <= slot_of(post_window);
        write_row_q[engine_of(post_window)] <= ROW_W'(PRE_ROWS + CORE_BEATS + offset_q);
      end
      if (pre_writes) begin
        write_q[engine_of(window_q + beat_opens)] <= 1'b1;
        write_slot_q[engine_of(window_q + beat_opens)] <= slot_of(window_q + beat_opens);
        write_row_q[engine_of(window_q + beat_opens)] <= ROW_W'(offset_q - PRE_START);
      end
      if (beat_opens) begin
        open_q[engine_of(window_q)] <= 1'b1;
        open_slot_q[engine_of(window_q)] <= slot_of(window_q);
        open_info_q <= '{tag: beat_tag, first: index_q == '0, bank: beat_bank};
      end
      if (beat_end) begin
        close_q[engine_of(core_window)] <= 1'b1;
        close_slot_q[engine_of(core_window)] <= slot_of(core_window);
        close_info_q[engine_of(core_window)] <= '{
            core_beats: BEATS_W'(offset_q + 1'b1),
            post_samples: '0,
            last: 1'b1,
            tlast: s_axis_tlast
        };
      end
      if (post_closes) begin
        close_q[engine_of(post_window)] <= 1'b1;
        close_slot_q[engine_of(post_window)] <= slot_of(post_window);
        close_info_q[engine_of(post_window)] <= '{
            core_beats: BEATS_W'(CORE_BEATS),
            post_samples: (offset_q == count_t'(POST_ROWS - 1)) ? POST_W'(A) :
                POST_W'(SAMPLES_PER_BEAT * (offset_q + 1)),
            last: 1'b0,
            tlast: 1'b0
        };
      end
    end
  end

  logic open_info_matches;

  assign open_info_matches = in_engine_open_info == open_info_q;

  for (genvar engine = 0; engine < E; engine++) begin : gen_record
    always_comb begin
      if (rst_n) begin
        a_write : assert (in_engine_wr_en[engine] == write_q[engine]);
        a_write_place :
        assert (!write_q[engine] || (in_engine_wr_slot[engine] == write_slot_q[engine] &&
                                     in_engine_wr_row[engine] == write_row_q[engine] &&
                                     in_engine_wr_data == write_data_q));
        a_open : assert (in_engine_open[engine] == open_q[engine]);
        a_open_record :
        assert (!open_q[engine] ||
                (in_engine_open_slot[engine] == open_slot_q[engine] && open_info_matches));
        a_close : assert (in_engine_close[engine] == close_q[engine]);
        a_close_record :
        assert (!close_q[engine] || (in_engine_close_slot[engine] == close_slot_q[engine] &&
                                     in_engine_close_info[engine] == close_info_q[engine]));
      end
    end
  end

  // One-beat sectors, an early tlast after more beats, a sector closed at
  // N_BITS without tlast, and a window closed by the one after it
  logic [E-1:0] one_beat;
  logic [E-1:0] early_tlast;
  logic [E-1:0] closed_at_n_bits;
  logic [E-1:0] closed_by_next;

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      one_beat[engine] = close_q[engine] && close_info_q[engine].tlast &&
          close_info_q[engine].core_beats == BEATS_W'(1) && open_q[engine];
      early_tlast[engine] = close_q[engine] && close_info_q[engine].tlast &&
          close_info_q[engine].core_beats > BEATS_W'(1);
      closed_at_n_bits[engine] = close_q[engine] && close_info_q[engine].last &&
          !close_info_q[engine].tlast;
      closed_by_next[engine] = close_q[engine] && !close_info_q[engine].last;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_one_beat_sector : cover (|one_beat);
      c_early_tlast : cover (|early_tlast);
      c_closed_at_n_bits : cover (|closed_at_n_bits);
      c_closed_by_next : cover (|closed_by_next);
    end
  end
`else
  // A slot is closed from the close of its window to the release by its
  // backward pass. The engine releases a slot only once it has closed, and
  // its passes read it only between its first write and the release: the
  // backward pass only while it is closed. A slot is taken from the open of
  // its window to the release.
  logic [E-1:0][1:0] closed_q;
  logic [E-1:0][1:0] taken_q;
  logic [E-1:0][1:0][1:0] released_q;

  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      always_comb begin
        m_release_closed : assume (!engine_in_release[engine][slot] || closed_q[engine][slot]);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          closed_q[engine][slot] <= 1'b0;
          taken_q[engine][slot] <= 1'b0;
          released_q[engine][slot] <= '0;
        end else begin
          if (in_engine_open[engine] && in_engine_open_slot[engine] == 1'(slot)) begin
            taken_q[engine][slot] <= 1'b1;
          end else if (engine_in_release[engine][slot]) begin
            taken_q[engine][slot] <= 1'b0;
          end
          if (in_engine_close[engine] && in_engine_close_slot[engine] == 1'(slot)) begin
            closed_q[engine][slot] <= 1'b1;
          end else if (engine_in_release[engine][slot]) begin
            closed_q[engine][slot] <= 1'b0;
          end
          released_q[engine][slot] <= {released_q[engine][slot][0], engine_in_release[engine][slot]};
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_no_write_when_closed :
        assert (!in_engine_wr_en[engine] || !closed_q[engine][in_engine_wr_slot[engine]]);
        a_no_close_when_closed :
        assert (!in_engine_close[engine] || !closed_q[engine][in_engine_close_slot[engine]]);
        a_open_released :
        assert (!in_engine_open[engine] || !taken_q[engine][in_engine_open_slot[engine]]);
        c_write_beside_closed :
        cover (in_engine_wr_en[engine] && closed_q[engine][!in_engine_wr_slot[engine]]);
        c_write_after_release :
        cover (in_engine_wr_en[engine] && released_q[engine][in_engine_wr_slot[engine]] != '0);
        c_open_after_release :
        cover (in_engine_open[engine] && released_q[engine][in_engine_open_slot[engine]] != '0);
      end
    end
  end
`endif

endmodule
