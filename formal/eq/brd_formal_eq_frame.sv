// Read framing, sector order, credit and handshake proofs of brd_eq_in and
// brd_eq_out, with the NCO, the datapath and the mark search as free inputs
module brd_formal_eq_frame
  import brd_eq_pkg::*;
  import brd_eq_formal_cfg_pkg::*;
(
    input logic                                             clk,
`ifdef BRD_FORMAL_EQ_HANDSHAKE
    input logic                                             rst_n_async,
    input logic                                             apb_psel,
    input logic                                             apb_penable,
    input logic                                             apb_pwrite,
    input logic           [                   11:0]         apb_paddr,
    input logic           [                   31:0]         apb_pwdata,
    input logic           [                    3:0]         apb_pstrb,
`endif
    input brd_eq_params_t                                   regs_in_params,
    input logic                                             regs_in_load_pending,
    input logic                                             s_axis_tvalid,
    input logic           [SAMPLES_PER_BEAT*ADC_W-1:0]      s_axis_tdata,
    input logic                                             s_axis_tlast,
    input logic           [                  TAG_W-1:0]     s_axis_tuser,
    input logic           [                 N_TAPS-1:0][COEF_W-1:0] regs_in_shadow,
    input logic                                             m_axis_tready,
    input logic                                             nco_take,
    input logic                                             nco_beat,
    input logic                                             nco_end,
    input logic           [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] fir_units_y,
    input logic                                             sync_hit,
    input logic                                             sync_miss,
    input logic           [                    2:0]         sync_offset,
    input logic                                             readback,
    input logic           [              READ_ID_W-1:0]     readback_read,
    input logic                                             watch_pick
);

`ifndef BRD_FORMAL_EQ_CREDIT
`ifndef BRD_FORMAL_EQ_HANDSHAKE
`define BRD_FORMAL_EQ_ORDER
`endif
`endif

  // Longest read in input beats, and most beats the NCO forms of one read.
  // The credit proof takes sectors of 16 beats, so that four reads in flight
  // can take all 64 credits.
  localparam int READ_LIMIT = 4;
`ifdef BRD_FORMAL_EQ_CREDIT
  localparam int SECTOR_BITS = 128;
  localparam int BEAT_LIMIT = 24;
  localparam int COUNT_W = 5;
`else
  localparam int SECTOR_BITS = N_BITS;
  localparam int BEAT_LIMIT = 4;
  localparam int COUNT_W = 3;
`endif
  // Issue to fir_units_valid at this configuration: two issue stages, two
  // interpolator stages and the four-stage FIR
  localparam int FLIGHT = 8;
  localparam int MARK_DELAY = 8;
  localparam int SECTOR_BEATS = SECTOR_BITS / SAMPLES_PER_BEAT;
  localparam int DEPTH = 64;
  localparam int CREDIT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic rst_n;
  logic in_regs_load_taken;
  logic in_regs_read_open;
  logic out_regs_done;
  logic out_regs_found;
  logic out_regs_short;
  logic out_regs_miss;
  logic in_regs_length_error;
  logic [N_TAPS-1:0][COEF_W-1:0] out_regs_coef;
  logic [PERIOD_W-1:0] out_regs_period;
  logic signed [ANGLE_W-1:0] out_regs_phase;
  logic signed [ANGLE_W-1:0] out_regs_delta;

`ifdef BRD_FORMAL_EQ_HANDSHAKE
  // Reset from a free input through the block's synchronizer, asserted in
  // the first cycle and then at any time, and the register unit for its
  // ready. Its parameters are not used, so that the reads may take any
  // within the limit below.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    m_reset_first : assume (started || !rst_n_async);
  end

  brd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n)
  );

  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  brd_eq_params_t regs_params_unused;
  logic regs_load_pending_unused;
  logic [N_TAPS-1:0][COEF_W-1:0] regs_shadow_unused;

  brd_eq_regs #(
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(SECTOR_BITS)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (3'b000),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .regs_in_params       (regs_params_unused),
      .regs_in_load_pending (regs_load_pending_unused),
      .regs_in_shadow       (regs_shadow_unused),
      .in_regs_load_taken   (in_regs_load_taken),
      .in_regs_read_open    (in_regs_read_open),
      .out_regs_done        (out_regs_done),
      .out_regs_found       (out_regs_found),
      .out_regs_short       (out_regs_short),
      .out_regs_miss        (out_regs_miss),
      .in_regs_length_error (in_regs_length_error),
      .out_regs_coef        (out_regs_coef),
      .out_regs_period      (out_regs_period),
      .out_regs_phase       (out_regs_phase),
      .out_regs_delta       (out_regs_delta)
  );
`else
  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;
`endif

  brd_eq_params_t in_params;
  logic load_pending;

  assign in_params = regs_in_params;
  assign load_pending = regs_in_load_pending;

  always_comb begin
    if (rst_n) begin
      m_read_limit :
      assume (regs_in_params.read_beats_max != '0 &&
              regs_in_params.read_beats_max <= READ_BEATS_W'(READ_LIMIT));
    end
  end

  // Units under proof
  logic s_axis_tready;
  brd_eq_params_t [READ_SLOTS-1:0] in_units_params;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef;
  logic out_in_release;
  logic [READ_ID_W-1:0] out_in_release_read;
  logic in_nco_valid;
  logic nco_in_ready;
  logic [SAMPLES_PER_BEAT-1:0][ADC_W-1:0] in_nco_samples;
  brd_eq_in_ctrl_t in_nco_ctrl;
  logic fir_units_valid;
  brd_eq_beat_t fir_units_beat;
  logic sync_units_valid;
  brd_eq_mark_t sync_units_mark;
  logic nco_out_issue;
  logic out_nco_ready;
  logic lms_out_valid;
  logic [READ_ID_W-1:0] lms_out_read;
  logic m_axis_tvalid;
  logic [SAMPLES_PER_BEAT*OUT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TAG_W-1:0] m_axis_tuser;

  brd_eq_in #(
      .ADC_W (ADC_W),
      .N_TAPS(N_TAPS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tlast        (s_axis_tlast),
      .s_axis_tuser        (s_axis_tuser),
      .regs_in_params      (in_params),
      .regs_in_load_pending(load_pending),
      .regs_in_shadow      (regs_in_shadow),
      .in_regs_load_taken  (in_regs_load_taken),
      .in_regs_read_open   (in_regs_read_open),
      .in_regs_length_error(in_regs_length_error),
      .in_units_params     (in_units_params),
      .in_units_load_coef  (in_units_load_coef),
      .out_in_release      (out_in_release),
      .out_in_release_read (out_in_release_read),
      .in_nco_valid        (in_nco_valid),
      .nco_in_ready        (nco_in_ready),
      .in_nco_samples      (in_nco_samples),
      .in_nco_ctrl         (in_nco_ctrl)
  );

`ifdef BRD_FORMAL_EQ_ORDER
  // Output queue of 8 entries and the head. At two beats a sector and four
  // reads in flight no more are ever queued, which a_queue_room shows, so
  // the queue of 64 entries behaves alike.
  defparam u_out.u_fifo.DEPTH = 8;

  // The tag is copied bit by bit, so one free bit shows its path
  always_comb begin
    if (rst_n) begin
      m_tag_bit : assume (s_axis_tuser[TAG_W-1:1] == '0);
    end
  end
`endif

  brd_eq_out #(
      .OUT_W (OUT_W),
      .N_TAPS(N_TAPS),
      .N_BITS(SECTOR_BITS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_units_params      (in_units_params),
      .fir_units_valid      (fir_units_valid),
      .fir_units_beat       (fir_units_beat),
      .fir_units_y          (fir_units_y),
      .sync_units_valid     (sync_units_valid),
      .sync_units_mark      (sync_units_mark),
      .zps_out_valid        (1'b0),
      .zps_out_read         ('0),
      .zps_out_phase        ('0),
      .zps_out_delta        ('0),
      .lms_out_valid        (lms_out_valid),
      .lms_out_read         (lms_out_read),
      .lms_out_coef         ('0),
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

  // NCO in the rules of brd_eq_nco: it takes the beats of one read at a
  // time and none after the read's last until the end token, issues beats
  // and the end token only against a credit, forms beats only once a beat of
  // the read is in, and sends the end token only after the last beat is in.
  // Beat m carries its number, the end token the number of formed beats.
  logic nco_open_q;
  logic nco_last_q;
  logic nco_length_error_q;
  logic [READ_ID_W-1:0] nco_read_q;
  count_t nco_beats_q;
  logic nco_accept;
  logic issue_beat;
  logic issue_end;

  assign nco_in_ready = nco_take && !nco_last_q;
  assign nco_accept = in_nco_valid && nco_in_ready;
  assign issue_beat = nco_beat && nco_open_q && out_nco_ready &&
      nco_beats_q < count_t'(BEAT_LIMIT);
  assign issue_end = nco_end && !nco_beat && nco_last_q && out_nco_ready;
  assign nco_out_issue = issue_beat || issue_end;

  always_ff @(posedge clk) begin
    if (!rst_n || issue_end) begin
      nco_open_q  <= 1'b0;
      nco_last_q  <= 1'b0;
      nco_beats_q <= '0;
    end else begin
      if (nco_accept) begin
        nco_open_q <= 1'b1;
        if (in_nco_ctrl.last) begin
          nco_last_q <= 1'b1;
          nco_length_error_q <= in_nco_ctrl.length_error;
        end
        if (in_nco_ctrl.first) begin
          nco_read_q <= in_nco_ctrl.read;
        end
      end
      nco_beats_q <= nco_beats_q + count_t'(issue_beat);
    end
  end

  // Fixed latency from the issue to the FIR output, with the watched bit
  typedef struct packed {
    logic watched;
    logic end_token;
    logic [READ_ID_W-1:0] read;
    count_t beat;
    logic length_error;
  } flight_t;

  logic [FLIGHT-1:0] flight_valid_q;
  flight_t flight_q[FLIGHT];
  flight_t issue_item;
  logic nco_watched_q;

  assign issue_item = '{
          watched: nco_watched_q,
          end_token: issue_end,
          read: nco_read_q,
          beat: nco_beats_q,
          length_error: issue_end && nco_length_error_q
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[FLIGHT-2:0], nco_out_issue};
    end
    flight_q[0] <= issue_item;
    for (int stage = 1; stage < FLIGHT; stage++) begin
      flight_q[stage] <= flight_q[stage-1];
    end
  end

  assign fir_units_valid = flight_valid_q[FLIGHT-1];

  always_comb begin
    fir_units_beat = '0;
    fir_units_beat.end_token = flight_q[FLIGHT-1].end_token;
    fir_units_beat.read = flight_q[FLIGHT-1].read;
    fir_units_beat.beat = BEAT_W'(flight_q[FLIGHT-1].beat);
    fir_units_beat.length_error = flight_q[FLIGHT-1].length_error;
  end

  // The watched bit beside brd_eq_out's delay line, which moves every cycle
  logic [MARK_DELAY-1:0] delay_watched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_watched_q <= '0;
    end else begin
      delay_watched_q <= {delay_watched_q[MARK_DELAY-2:0],
                          fir_units_valid && flight_q[FLIGHT-1].watched};
    end
  end

  // Mark search in the rules of brd_eq_sync, whose outcome of a beat comes
  // in the cycle the beat leaves the delay line. One outcome a read: found
  // at a beat with an offset, missed at a beat, or missed at the end token
  // when the read has none yet.
  logic sync_decided_q;
  logic exit_beat;
  logic exit_end;
  logic sync_found;
  logic sync_missed;

  assign exit_beat = u_out.exit_valid && !u_out.exit_item.end_token;
  assign exit_end = u_out.exit_valid && u_out.exit_item.end_token;
  assign sync_found = exit_beat && !sync_decided_q && sync_hit;
  assign sync_missed = !sync_decided_q && ((exit_beat && !sync_hit && sync_miss) || exit_end);
  assign sync_units_valid = sync_found || sync_missed;

  always_comb begin
    sync_units_mark = '0;
    sync_units_mark.read = u_out.exit_item.read;
    sync_units_mark.found = sync_found;
    sync_units_mark.beat = u_out.exit_item.beat;
    sync_units_mark.offset = sync_found ? sync_offset : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_decided_q <= 1'b0;
    end else if (u_out.exit_valid) begin
      sync_decided_q <= !exit_end && (sync_decided_q || sync_units_valid);
    end
  end

  // Read-back set of the LMS in the rules of brd_eq_ted: one for each read
  // that found its mark, from the cycle its outcome leaves the delay line,
  // and never after the read's slot is released
  logic [READ_SLOTS-1:0] readback_open_q;
  logic [READ_SLOTS-1:0] readback_open;

  always_comb begin
    readback_open = readback_open_q;
    if (sync_found) begin
      readback_open[u_out.exit_item.read] = 1'b1;
    end
  end

  assign lms_out_valid = readback && readback_open[readback_read];
  assign lms_out_read = readback_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readback_open_q <= '0;
    end else begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        if ((lms_out_valid && lms_out_read == READ_ID_W'(slot)) ||
            (out_in_release && out_in_release_read == READ_ID_W'(slot))) begin
          readback_open_q[slot] <= 1'b0;
        end else begin
          readback_open_q[slot] <= readback_open[slot];
        end
      end
    end
  end

  // Reference framing of the input stream. A read closes on tlast or on beat
  // READ_BEATS_MAX - 1, its slots go in turn, and every accepted beat goes
  // to the NCO with these flags.
  logic s_fire;
  logic ref_open_q;
  logic [READ_BEATS_W-1:0] ref_beat_q;
  logic [READ_BEATS_W-1:0] ref_limit_q;
  logic [READ_ID_W-1:0] ref_slot_q;
  logic [READ_BEATS_W-1:0] ref_limit;
  logic ref_at_limit;
  brd_eq_in_ctrl_t ref_ctrl;
  brd_eq_in_ctrl_t stage_ctrl_q;
  logic m_fire;
  logic sector_done;

  assign s_fire = s_axis_tvalid && s_axis_tready;
  assign m_fire = m_axis_tvalid && m_axis_tready;
  assign sector_done = m_fire && m_axis_tlast;
  assign ref_limit = ref_open_q ? ref_limit_q : in_params.read_beats_max;
  assign ref_at_limit = (ref_open_q ? ref_beat_q : '0) == ref_limit - 1'b1;
  assign ref_ctrl = '{
          read: ref_open_q ? ref_slot_q - 1'b1 : ref_slot_q,
          first: !ref_open_q,
          last: s_axis_tlast || ref_at_limit,
          length_error: !s_axis_tlast && ref_at_limit
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_open_q <= 1'b0;
      ref_beat_q <= '0;
      ref_slot_q <= '0;
    end else if (s_fire) begin
      ref_open_q <= !ref_ctrl.last;
      ref_beat_q <= ref_ctrl.last ? '0 : (ref_open_q ? ref_beat_q : '0) + 1'b1;
      if (!ref_open_q) begin
        ref_limit_q <= in_params.read_beats_max;
        ref_slot_q  <= ref_slot_q + 1'b1;
      end
    end
    if (s_fire) begin
      stage_ctrl_q <= ref_ctrl;
    end
  end

  // Output beat held in the cycle before
  logic held_q;
  logic [SAMPLES_PER_BEAT*OUT_W-1:0] held_data_q;
  logic held_last_q;
  logic [TAG_W-1:0] held_user_q;

  always_ff @(posedge clk) begin
    held_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_data_q <= m_axis_tdata;
    held_last_q <= m_axis_tlast;
    held_user_q <= m_axis_tuser;
  end

`ifndef BRD_FORMAL_EQ_HANDSHAKE
  // Watched read, picked by a free input at its first beat, with the reads
  // ahead of it at the NCO and at the output
  logic [2:0] reads_open_q;
  logic [2:0] nco_lag_q;
  logic s_first;
  logic nco_first;
  logic watch_now;
  logic watch_taken_q;
  logic watch_out_q;
  logic [2:0] watch_out_ahead_q;
  logic [2:0] watch_nco_ahead_q;
  logic watch_nco_wait_q;
  logic [TAG_W-1:0] watch_tag_q;
  count_t watch_beats_q;
  logic watch_ended_q;
  logic watch_known_q;
  logic watch_found_q;
  count_t watch_mark_beat_q;
  logic [2:0] watch_offset_q;
  logic watch_length_error_q;
  logic [1:0] watch_sent_q;
  logic watch_current;

  assign s_first = s_fire && !ref_open_q;
  assign nco_first = nco_accept && in_nco_ctrl.first;
  assign watch_now = s_first && watch_pick && !watch_taken_q;
  assign watch_current = watch_out_q && watch_out_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q <= '0;
      nco_lag_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 3'(s_first) - 3'(sector_done);
      nco_lag_q <= nco_lag_q + 3'(s_first) - 3'(nco_first);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_taken_q <= 1'b0;
      watch_out_q <= 1'b0;
      watch_nco_wait_q <= 1'b0;
      nco_watched_q <= 1'b0;
      watch_known_q <= 1'b0;
      watch_ended_q <= 1'b0;
    end else begin
      if (watch_now) begin
        watch_taken_q <= 1'b1;
        watch_out_q <= 1'b1;
        watch_out_ahead_q <= reads_open_q - 3'(sector_done);
        watch_nco_wait_q <= 1'b1;
        watch_nco_ahead_q <= nco_lag_q - 3'(nco_first);
        watch_tag_q <= s_axis_tuser;
        watch_beats_q <= '0;
        watch_sent_q <= '0;
      end
      if (sector_done && watch_out_q) begin
        if (watch_out_ahead_q == '0) begin
          watch_out_q <= 1'b0;
        end else begin
          watch_out_ahead_q <= watch_out_ahead_q - 1'b1;
        end
      end
      if (m_fire && watch_current) begin
        watch_sent_q <= watch_sent_q + 1'b1;
      end

      // The watched read through the NCO
      if (nco_first && watch_nco_wait_q) begin
        if (watch_nco_ahead_q == '0) begin
          watch_nco_wait_q <= 1'b0;
          nco_watched_q <= 1'b1;
        end else begin
          watch_nco_ahead_q <= watch_nco_ahead_q - 1'b1;
        end
      end
      if (nco_watched_q && issue_beat) begin
        watch_beats_q <= watch_beats_q + 1'b1;
      end
      if (nco_watched_q && issue_end) begin
        nco_watched_q <= 1'b0;
        watch_ended_q <= 1'b1;
        watch_length_error_q <= nco_length_error_q;
      end

      // Its outcome at the delay line's exit
      if (delay_watched_q[MARK_DELAY-1] && sync_units_valid) begin
        watch_known_q <= 1'b1;
        watch_found_q <= sync_found;
        watch_mark_beat_q <= count_t'(u_out.exit_item.beat);
        watch_offset_q <= sync_offset;
      end
    end
  end

  // Sector beats the watched read must give with the beats formed so far
  logic [COUNT_W+3:0] mark_end;
  logic [COUNT_W+3:0] data_formed;
  logic [COUNT_W+3:0] data_beats;
  logic [COUNT_W+3:0] expected_beats;

  assign mark_end = {watch_mark_beat_q, 3'b000} + (COUNT_W + 4)'(watch_offset_q);
  assign data_formed = {watch_beats_q, 3'b000} - 1'b1 - mark_end;
  assign data_beats = (data_formed + 7) >> 3;

  always_comb begin
    if (!watch_found_q) begin
      expected_beats = 1;
    end else if (data_beats == '0) begin
      expected_beats = 1;
    end else if (data_beats > (COUNT_W + 4)'(SECTOR_BEATS)) begin
      expected_beats = (COUNT_W + 4)'(SECTOR_BEATS);
    end else begin
      expected_beats = data_beats;
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef BRD_FORMAL_EQ_CREDIT
      // The output queue is never written when full
      a_no_overflow :
      assert (!(u_out.u_fifo.memory_write && u_out.u_fifo.memory_count == 7'(DEPTH)));
      a_credit_bound : assert (u_out.reserved <= CREDIT_W'(DEPTH));
      // Lemmas: every credit taken is a beat or token in flight, a formed beat
      // waiting or pushed, or a beat in the queue
      l_credit :
      assert (8'(u_out.reserved) == 8'($countones(flight_valid_q)) +
              8'($countones(u_out.delay_valid)) + 8'(u_out.pending_valid) +
              8'(u_out.push_valid) + 8'(u_out.u_fifo.memory_count) + 8'(u_out.head_valid));
      l_ready : assert (!out_nco_ready || u_out.reserved < CREDIT_W'(DEPTH));
      l_head : assert (u_out.head_valid || u_out.u_fifo.memory_count == '0);
`else
      // Every accepted beat reaches the NCO with the flags of its read
      a_in_frame : assert (!in_nco_valid || in_nco_ctrl == stage_ctrl_q);
      // Lemma: brd_eq_in frames the stream as the reference does
      l_in_frame :
      assert (u_in.read_active == ref_open_q && u_in.read_beat == ref_beat_q &&
              u_in.next_slot == ref_slot_q &&
              (!ref_open_q || (u_in.read_last_index == ref_limit_q - 1'b1 &&
                               u_in.read_slot == ref_slot_q - 1'b1)));
      a_queue_room : assert (!(u_out.u_fifo.memory_write && u_out.u_fifo.memory_count == 4'd8));
      // A held output beat stays offered with the tag of its slot
      a_tuser_held : assert (!held_q || (m_axis_tvalid && m_axis_tuser == held_user_q));
      // No sector without a read
      a_sector_read : assert (!m_fire || reads_open_q != '0);
      // The watched read's sector carries its tag, comes after every sector
      // of an earlier read, and ends after the beats its outcome gives
      a_sector_tag : assert (!(m_fire && watch_current) || m_axis_tuser == watch_tag_q);
      a_sector_known : assert (!(m_fire && watch_current) || watch_known_q);
      a_sector_beats :
      assert (!(m_fire && watch_current) ||
              (m_axis_tlast ? (COUNT_W + 4)'(watch_sent_q) + 1'b1 == expected_beats :
                              (COUNT_W + 4)'(watch_sent_q) + 1'b1 < expected_beats));
`endif
    end
  end

`ifdef BRD_FORMAL_EQ_COVER
  logic watch_whole;

  assign watch_whole = sector_done && watch_current;

  always_comb begin
    if (rst_n) begin
`ifdef BRD_FORMAL_EQ_CREDIT
      c_no_credit : cover (!out_nco_ready && u_out.reserved == CREDIT_W'(DEPTH) && nco_beat);
`else
      c_sync_miss : cover (watch_whole && !watch_found_q && watch_ended_q);
      c_full_sector :
      cover (watch_whole && watch_found_q && watch_sent_q == 2'(SECTOR_BEATS - 1));
      c_short_read : cover (watch_whole && watch_found_q && data_formed < (COUNT_W + 4)'(N_BITS));
      c_mark_at_end :
      cover (watch_whole && watch_found_q && watch_mark_beat_q + 1'b1 == watch_beats_q &&
             watch_offset_q == 3'd7);
      c_length_error : cover (watch_whole && watch_length_error_q);
`endif
    end
  end
`endif
`endif

`ifdef BRD_FORMAL_EQ_HANDSHAKE
  always_ff @(posedge clk) begin
    nco_watched_q <= 1'b0;
  end

  always_comb begin
    // Nothing is offered or accepted in reset
    a_reset_ports : assert (rst_n || (!s_axis_tready && !m_axis_tvalid && !apb_pready));
    // A held output beat stays with its data and tlast while it is offered.
    // That it stays offered, and its tuser, are checked with the sector order.
    if (rst_n && held_q && m_axis_tvalid) begin
      a_output_held : assert (m_axis_tdata == held_data_q && m_axis_tlast == held_last_q);
    end
  end

`ifdef BRD_FORMAL_EQ_COVER
  logic offered_q = 1'b0;
  logic run_q = 1'b0;
  logic after_traffic_q = 1'b0;

  always_ff @(posedge clk) begin
    offered_q <= rst_n && m_axis_tvalid;
    run_q <= rst_n;
    if (!rst_n && offered_q) begin
      after_traffic_q <= 1'b1;
    end
  end

  always_comb begin
    c_held_taken : cover (rst_n && held_q && m_fire);
    c_reset_offered : cover (!rst_n && offered_q);
    c_first_after_reset : cover (rst_n && !run_q && after_traffic_q && s_fire);
  end
`endif
`endif

endmodule
