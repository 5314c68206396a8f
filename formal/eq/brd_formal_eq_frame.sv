// Read framing, sector order, credit and handshake proofs of brd_eq_in and
// brd_eq_out, with the NCO and the mark search as free inputs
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
    input logic           [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0] nco_interp_taps,
    input logic           [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] nco_interp_phase,
    input logic           [                 N_TAPS-1:0][COEF_W-1:0] lms_fir_coef,
    input logic                                             sync_hit,
    input logic                                             sync_miss,
    input logic           [                    2:0]         sync_offset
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
  // Issue to fir_units_valid: two issue stages, two interpolator stages and
  // the FIR
  localparam int ISSUE_STAGES = 2;
  localparam int INTERP_STAGES = 2;
  localparam int FIR_STAGES = $clog2(N_TAPS + 1) + 1;
  localparam int FLIGHT = ISSUE_STAGES + INTERP_STAGES + FIR_STAGES;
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
  logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] fir_units_y;
  logic [N_TAPS-1:0][COEF_W-1:0] fir_out_coef;
  logic sync_units_valid;
  brd_eq_mark_t sync_units_mark;
  logic nco_out_issue;
  logic out_nco_ready;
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
  // Output queue of brd_eq_out
  localparam int QUEUE_DEPTH = DEPTH;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  // Fields of a queue entry of brd_eq_out: last, then the read's slot
  localparam int ENTRY_LAST = 5;
  localparam int ENTRY_READ = 3;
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
      .fir_out_coef         (fir_out_coef),
      .sync_units_valid     (sync_units_valid),
      .sync_units_mark      (sync_units_mark),
      .zps_out_valid        (1'b0),
      .zps_out_read         ('0),
      .zps_out_phase        ('0),
      .zps_out_delta        ('0),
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

  // Issue stages of the NCO, then the interpolator and the FIR. Their
  // samples are free, since no rule proved here reads them.
  logic [ISSUE_STAGES-1:0] issue_valid_q;
  brd_eq_beat_t issue_beat_q[ISSUE_STAGES];
  brd_eq_beat_t issue_item;

  always_comb begin
    issue_item = '0;
    issue_item.end_token = issue_end;
    issue_item.read = nco_read_q;
    issue_item.beat = BEAT_W'(nco_beats_q);
    issue_item.first = nco_beats_q == '0;
    issue_item.length_error = issue_end && nco_length_error_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[0], nco_out_issue};
    end
    if (nco_out_issue) begin
      issue_beat_q[0] <= issue_item;
    end
    if (issue_valid_q[0]) begin
      issue_beat_q[1] <= issue_beat_q[0];
    end
  end

  logic interp_fir_valid;
  brd_eq_beat_t interp_fir_beat;
  logic [SAMPLES_PER_BEAT-1:0][ADC_W+2:0] interp_fir_x;
  logic [SAMPLES_PER_BEAT-1:0][ADC_W+2:0] fir_ted_x;

  brd_eq_interp #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_interp (
      .clk             (clk),
      .rst_n           (rst_n),
      .nco_interp_valid(issue_valid_q[ISSUE_STAGES-1]),
      .nco_interp_beat (issue_beat_q[ISSUE_STAGES-1]),
      .nco_interp_taps (nco_interp_taps),
      .nco_interp_phase(nco_interp_phase),
      .interp_fir_valid(interp_fir_valid),
      .interp_fir_beat (interp_fir_beat),
      .interp_fir_x    (interp_fir_x)
  );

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

  // Beats and end tokens from the issue to the FIR output, youngest first
  logic [FLIGHT-1:0] flight_valid;
  brd_eq_beat_t flight_item[FLIGHT];

  always_comb begin
    for (int stage = 0; stage < ISSUE_STAGES; stage++) begin
      flight_valid[stage] = issue_valid_q[stage];
      flight_item[stage] = issue_beat_q[stage];
    end
    flight_valid[ISSUE_STAGES] = u_interp.valid_x1;
    flight_item[ISSUE_STAGES] = u_interp.beat_x1;
    flight_valid[ISSUE_STAGES+1] = interp_fir_valid;
    flight_item[ISSUE_STAGES+1] = interp_fir_beat;
    for (int stage = 0; stage < FIR_STAGES; stage++) begin
      flight_valid[ISSUE_STAGES+INTERP_STAGES+stage] = u_fir.valid_q[stage+1];
      flight_item[ISSUE_STAGES+INTERP_STAGES+stage] = u_fir.beat_q[stage+1];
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

`ifdef BRD_FORMAL_EQ_CREDIT
  always_comb begin
    if (rst_n) begin
      // The output queue is never written when full
      a_no_overflow :
      assert (!(u_out.u_fifo.memory_write && u_out.u_fifo.memory_count == 7'(DEPTH)));
      a_credit_bound : assert (u_out.reserved <= CREDIT_W'(DEPTH));
      // Lemmas: every credit taken is a beat or token in flight, a formed beat
      // waiting or pushed, or a beat in the queue
      l_credit :
      assert (8'(u_out.reserved) == 8'($countones(flight_valid)) +
              8'($countones(u_out.delay_valid)) + 8'(u_out.pending_valid) +
              8'(u_out.push_valid) + 8'(u_out.u_fifo.memory_count) + 8'(u_out.head_valid));
      l_ready : assert (!out_nco_ready || u_out.reserved < CREDIT_W'(DEPTH));
      l_head : assert (u_out.head_valid || u_out.u_fifo.memory_count == '0);
    end
  end

`ifdef BRD_FORMAL_EQ_COVER
  always_comb begin
    if (rst_n) begin
      c_no_credit : cover (!out_nco_ready && u_out.reserved == CREDIT_W'(DEPTH) && nco_beat);
    end
  end
`endif
`endif

`ifdef BRD_FORMAL_EQ_ORDER
  // Reads by number, modulo 8. A read is counted in at its first input beat,
  // opened and ended at the NCO, closed as its end token leaves the delay
  // line, taken with the last beat of its sector and freed with its slot.
  typedef logic [2:0] number_t;
  localparam int NUMBERS = 8;

  number_t reads_in_q;
  number_t reads_opened_q;
  number_t reads_ended_q;
  number_t reads_closed_q;
  number_t reads_taken_q;
  number_t reads_freed_q;
  count_t exit_beats_q;
  count_t sent_q;
  logic s_first;
  logic nco_first;

  assign s_first = s_fire && !ref_open_q;
  assign nco_first = nco_accept && in_nco_ctrl.first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_in_q <= '0;
      reads_opened_q <= '0;
      reads_ended_q <= '0;
      reads_closed_q <= '0;
      reads_taken_q <= '0;
      reads_freed_q <= '0;
      exit_beats_q <= '0;
      sent_q <= '0;
    end else begin
      reads_in_q <= reads_in_q + number_t'(s_first);
      reads_opened_q <= reads_opened_q + number_t'(nco_first);
      reads_ended_q <= reads_ended_q + number_t'(issue_end);
      reads_closed_q <= reads_closed_q + number_t'(exit_end);
      reads_taken_q <= reads_taken_q + number_t'(sector_done);
      reads_freed_q <= reads_freed_q + number_t'(out_in_release);
      exit_beats_q <= exit_end ? '0 : exit_beats_q + count_t'(exit_beat);
      sent_q <= sector_done ? '0 : sent_q + count_t'(m_fire);
    end
  end

  // Reference of every read: its tag, the beats the NCO formed and its mark
  // outcome, each kept under the read's number
  logic [TAG_W-1:0] ref_tag_q[NUMBERS];
  count_t ref_beats_q[NUMBERS];
  logic [NUMBERS-1:0] ref_known_q;
  logic [NUMBERS-1:0] ref_found_q;
  count_t ref_mark_q[NUMBERS];
  logic [2:0] ref_offset_q[NUMBERS];
  logic [NUMBERS-1:0] ref_length_error_q;
  logic [NUMBERS-1:0] ref_reused_q;
  logic [READ_SLOTS-1:0] slot_used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else if (s_first) begin
      slot_used_q[ref_slot_q] <= 1'b1;
    end
    if (s_first) begin
      ref_tag_q[reads_in_q] <= s_axis_tuser;
      ref_known_q[reads_in_q] <= 1'b0;
      ref_reused_q[reads_in_q] <= slot_used_q[ref_slot_q];
    end
    if (issue_end) begin
      ref_beats_q[reads_ended_q] <= nco_beats_q;
      ref_length_error_q[reads_ended_q] <= nco_length_error_q;
    end
    if (sync_units_valid) begin
      ref_known_q[reads_closed_q] <= 1'b1;
      ref_found_q[reads_closed_q] <= sync_found;
      ref_mark_q[reads_closed_q] <= count_t'(u_out.exit_item.beat);
      ref_offset_q[reads_closed_q] <= sync_offset;
    end
  end

  // Output beats of a sector from the beats formed and the mark outcome:
  // max(1, ceil(n / 8)) for n data samples after the mark, at most a sector,
  // or one beat for a miss
  localparam int DATA_W = COUNT_W + 4;

  function automatic logic [DATA_W-1:0] data_samples(input count_t beats, input count_t mark,
                                                     input logic [2:0] offset);
    return {1'b0, beats, 3'b000} - 1'b1 - ({1'b0, mark, 3'b000} + DATA_W'(offset));
  endfunction

  function automatic count_t sector_length(input count_t beats, input logic found,
                                           input count_t mark, input logic [2:0] offset);
    logic [DATA_W-1:0] data_beats;
    data_beats = (data_samples(beats, mark, offset) + DATA_W'(7)) >> 3;
    if (!found || data_beats == '0) begin
      return count_t'(1);
    end else if (data_beats > DATA_W'(SECTOR_BEATS)) begin
      return count_t'(SECTOR_BEATS);
    end
    return count_t'(data_beats);
  endfunction

  // Beats formed so far, for a read still at the NCO too
  function automatic count_t beats_of(input number_t read);
    return read == reads_ended_q ? nco_beats_q : ref_beats_q[read];
  endfunction

  function automatic count_t expected_of(input number_t read);
    return sector_length(beats_of(read), ref_found_q[read], ref_mark_q[read], ref_offset_q[read]);
  endfunction

  logic [TAG_W-1:0] taken_tag;
  count_t taken_length;

  assign taken_tag = ref_tag_q[reads_taken_q];
  assign taken_length = expected_of(reads_taken_q);

  always_comb begin
    if (rst_n) begin
      // Every accepted beat reaches the NCO with the flags of its read
      a_in_frame : assert (!in_nco_valid || in_nco_ctrl == stage_ctrl_q);
      a_queue_room :
      assert (!(u_out.u_fifo.memory_write &&
                u_out.u_fifo.memory_count == QUEUE_COUNT_W'(QUEUE_DEPTH)));
      // A held output beat stays offered with the tag of its slot
      a_tuser_held : assert (!held_q || (m_axis_tvalid && m_axis_tuser == held_user_q));
      // Every output beat belongs to the oldest read whose sector has not
      // left, carries its tag, and tlast comes after exactly the beats of
      // its outcome
      a_sector_read : assert (!m_fire || reads_taken_q != reads_in_q);
      a_sector_tag : assert (!m_fire || m_axis_tuser == taken_tag);
      a_sector_known : assert (!m_fire || ref_known_q[reads_taken_q]);
      a_sector_beats :
      assert (!m_fire || (m_axis_tlast ? sent_q + 1'b1 == taken_length :
                                         sent_q + 1'b1 < taken_length));
    end
  end

  // Lemmas. The reads in flight, from the oldest one not freed, are counted
  // in order at every stage.
  number_t in_flight;
  number_t opened;
  number_t ended;
  number_t closed;
  number_t taken;

  assign in_flight = reads_in_q - reads_freed_q;
  assign opened = reads_opened_q - reads_freed_q;
  assign ended = reads_ended_q - reads_freed_q;
  assign closed = reads_closed_q - reads_freed_q;
  assign taken = reads_taken_q - reads_freed_q;

  function automatic number_t place_of(input int slot);
    return number_t'(READ_ID_W'(READ_ID_W'(slot) - READ_ID_W'(reads_freed_q)));
  endfunction

  // Slots, tags and flags of the reads in flight
  logic slots_ok;

  always_comb begin
    number_t read;
    slots_ok = 1'b1;
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      slots_ok &= u_in.slot_busy[slot] == (place_of(slot) < in_flight);
      slots_ok &= u_out.closed[slot] == (place_of(slot) < closed);
      slots_ok &= u_out.taken[slot] == (place_of(slot) < taken);
    end
    for (int place = 0; place < READ_SLOTS; place++) begin
      read = reads_freed_q + number_t'(place);
      if (number_t'(place) < in_flight) begin
        slots_ok &= u_in.in_units_params[READ_ID_W'(read)].tag == ref_tag_q[read];
      end
      if (number_t'(place) > closed && number_t'(place) < in_flight) begin
        slots_ok &= !ref_known_q[read];
      end
      if (number_t'(place) < closed) begin
        slots_ok &= ref_known_q[read] &&
            (!ref_found_q[read] || ref_mark_q[read] < ref_beats_q[read]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // brd_eq_in frames the stream as the reference does
      l_in_frame :
      assert (u_in.read_active == ref_open_q && u_in.read_beat == ref_beat_q &&
              u_in.next_slot == ref_slot_q && ref_slot_q == READ_ID_W'(reads_in_q) &&
              (ref_open_q ? (ref_beat_q != '0 && ref_beat_q <= ref_limit_q - 1'b1 &&
                             ref_limit_q <= READ_BEATS_W'(READ_LIMIT)) : ref_beat_q == '0) &&
              (!ref_open_q || (u_in.read_last_index == ref_limit_q - 1'b1 &&
                               u_in.read_slot == ref_slot_q - 1'b1)));
      l_counts :
      assert (in_flight <= number_t'(READ_SLOTS) && opened <= in_flight && ended <= opened &&
              closed <= ended && taken <= closed + 1'b1 && taken <= opened &&
              (closed == '0 || taken == '0));
      l_slots : assert (slots_ok);
      l_release : assert (!out_in_release || out_in_release_read == READ_ID_W'(reads_freed_q));
    end
  end

  // The input stage and the NCO
  always_comb begin
    if (rst_n) begin
      l_stage :
      assert (number_t'(reads_in_q - reads_opened_q) ==
              number_t'(in_nco_valid && in_nco_ctrl.first) &&
              (!in_nco_valid || in_nco_ctrl.read ==
               READ_ID_W'(in_nco_ctrl.first ? reads_opened_q : reads_opened_q - 1'b1)) &&
              (!(in_nco_valid && !in_nco_ctrl.first) || (nco_open_q && !nco_last_q)) &&
              (!(in_nco_valid && in_nco_ctrl.first) || !nco_open_q || nco_last_q));
      l_input_open :
      assert (!ref_open_q || (!(in_nco_valid && in_nco_ctrl.last) &&
                              (in_nco_valid || (nco_open_q && !nco_last_q &&
                                                reads_opened_q == reads_in_q))));
      l_input_closed :
      assert ((ref_open_q || in_nco_valid || !nco_open_q || nco_last_q) &&
              (!in_nco_valid || (in_nco_ctrl.read == READ_ID_W'(reads_in_q - 1'b1) &&
                                 (in_nco_ctrl.last || ref_open_q))));
      l_nco :
      assert (nco_beats_q <= count_t'(BEAT_LIMIT) && (!nco_last_q || nco_open_q) &&
              (nco_open_q ? (reads_opened_q == reads_ended_q + 1'b1 &&
                             nco_read_q == READ_ID_W'(reads_ended_q)) :
                            (reads_opened_q == reads_ended_q && nco_beats_q == '0)));
    end
  end

  // Beats and end tokens between the NCO and the delay line's exit, youngest
  // first. The items of a read come in beat order after those of the read
  // before, and its end token gives the number of beats formed.
  localparam int PIPE = FLIGHT + MARK_DELAY;

  logic [PIPE-1:0] pipe_valid;
  logic [PIPE-1:0] pipe_end;
  logic [READ_ID_W-1:0] pipe_read[PIPE];
  logic [BEAT_W-1:0] pipe_beat[PIPE];
  logic pipe_ok;

  always_comb begin
    for (int stage = 0; stage < FLIGHT; stage++) begin
      pipe_valid[stage] = flight_valid[stage];
      pipe_end[stage] = flight_item[stage].end_token;
      pipe_read[stage] = flight_item[stage].read;
      pipe_beat[stage] = flight_item[stage].beat;
    end
    for (int stage = 0; stage < MARK_DELAY; stage++) begin
      pipe_valid[FLIGHT+stage] = u_out.delay_valid[stage];
      pipe_end[FLIGHT+stage] = u_out.delay_item[stage].end_token;
      pipe_read[FLIGHT+stage] = u_out.delay_item[stage].read;
      pipe_beat[FLIGHT+stage] = u_out.delay_item[stage].beat;
    end
  end

  // Read number and beat count ahead of each stage, from the exit back
  number_t pipe_read_ahead[PIPE+1];
  count_t pipe_beats_ahead[PIPE+1];
  logic [PIPE:0] pipe_stage_ok;

  assign pipe_read_ahead[PIPE] = reads_closed_q;
  assign pipe_beats_ahead[PIPE] = exit_beats_q;
  assign pipe_stage_ok[PIPE] = exit_beats_q <= count_t'(BEAT_LIMIT);

  for (genvar stage = 0; stage < PIPE; stage++) begin : gen_pipe
    logic item_ok;

    assign item_ok = pipe_read[stage] == READ_ID_W'(pipe_read_ahead[stage+1]) &&
        pipe_beat[stage] == BEAT_W'(pipe_beats_ahead[stage+1]) &&
        (pipe_end[stage] ? (ref_beats_q[pipe_read_ahead[stage+1]] == pipe_beats_ahead[stage+1] &&
                            number_t'(pipe_read_ahead[stage+1] - reads_closed_q) <
                            number_t'(reads_ended_q - reads_closed_q)) :
                           pipe_beats_ahead[stage+1] < count_t'(BEAT_LIMIT));
    assign pipe_stage_ok[stage] = !pipe_valid[stage] || item_ok;
    assign pipe_read_ahead[stage] = pipe_read_ahead[stage+1] +
        number_t'(pipe_valid[stage] && pipe_end[stage]);
    assign pipe_beats_ahead[stage] = !pipe_valid[stage] ? pipe_beats_ahead[stage+1] :
        pipe_end[stage] ? '0 : pipe_beats_ahead[stage+1] + 1'b1;
  end

  assign pipe_ok = &pipe_stage_ok && pipe_read_ahead[0] == reads_ended_q &&
      pipe_beats_ahead[0] == nco_beats_q;

  // Sector state of the read at the exit
  number_t open_read;
  logic open_known;
  logic open_found;
  count_t open_mark;
  logic open_whole;
  count_t open_formed;
  count_t open_emitted;
  logic mark_ok;

  assign open_read = reads_closed_q;
  assign open_known = reads_closed_q != reads_in_q && ref_known_q[open_read];
  assign open_found = open_known && ref_found_q[open_read];
  assign open_mark = ref_mark_q[open_read];
  assign open_whole = ref_offset_q[open_read] == 3'd7;
  assign open_formed = exit_beats_q - open_mark - 1'b1;
  assign open_emitted = !u_out.started ? '0 :
      open_formed > count_t'(SECTOR_BEATS) ? count_t'(SECTOR_BEATS) : open_formed;

  always_comb begin
    mark_ok = 1'b1;
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      if (open_known && READ_ID_W'(open_read) == READ_ID_W'(slot)) begin
        mark_ok &= u_out.mark_valid[slot] &&
            u_out.mark_store[slot].found == ref_found_q[open_read] &&
            (!open_found || (u_out.mark_store[slot].beat == BEAT_W'(open_mark) &&
                             u_out.mark_store[slot].offset == ref_offset_q[open_read]));
      end else begin
        mark_ok &= !u_out.mark_valid[slot] || !u_out.mark_store[slot].found;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      l_pipe : assert (pipe_ok);
      l_mark :
      assert (mark_ok && sync_decided_q == open_known &&
              (!open_found || open_mark < exit_beats_q));
      l_started : assert (u_out.started == (open_found && exit_beats_q > open_mark));
      l_emitted :
      assert (count_t'(u_out.emitted) == open_emitted &&
              u_out.complete == (open_emitted == count_t'(SECTOR_BEATS)));
      l_pending :
      assert ((!u_out.pending_valid || (u_out.started && open_whole && open_emitted != '0 &&
                                        u_out.exit_item.read == READ_ID_W'(open_read))) &&
              (!(u_out.started && open_whole && open_emitted != '0 && !u_out.complete) ||
               u_out.pending_valid) &&
              u_out.pending_last == (u_out.pending_valid && u_out.complete));
    end
  end

  // Output beats formed and not yet taken, oldest first: the head, the
  // queue, the push stage and the pending beat. Each sector is whole for a
  // closed read, and has the beats formed so far for the read at the exit.
  localparam int PLACES = QUEUE_DEPTH + 3;
  localparam int PENDING_PLACE = QUEUE_DEPTH + 2;

  logic [PLACES-1:0] entry_valid;
  logic [PLACES-1:0] entry_last;
  logic [READ_ID_W-1:0] entry_read[PLACES];
  logic entries_ok;

  always_comb begin
    logic [QUEUE_PTR_W-1:0] pointer;
    entry_valid[0] = u_out.head_valid;
    entry_last[0] = u_out.head.last;
    entry_read[0] = u_out.head.read;
    for (int place = 0; place < QUEUE_DEPTH; place++) begin
      pointer = u_out.u_fifo.read_ptr + QUEUE_PTR_W'(place);
      entry_valid[1+place] = QUEUE_COUNT_W'(place) < u_out.u_fifo.memory_count;
      entry_last[1+place] = u_out.u_fifo.gen_slice[0].memory[pointer][ENTRY_LAST];
      entry_read[1+place] = u_out.u_fifo.gen_slice[0].memory[pointer][ENTRY_READ+:READ_ID_W];
    end
    entry_valid[QUEUE_DEPTH+1] = u_out.push_valid;
    entry_last[QUEUE_DEPTH+1] = u_out.push_entry.last;
    entry_read[QUEUE_DEPTH+1] = u_out.push_entry.read;
    entry_valid[PENDING_PLACE] = u_out.pending_valid;
    entry_last[PENDING_PLACE] = u_out.pending_last;
    entry_read[PENDING_PLACE] = u_out.exit_item.read;
  end

  // Read number and sector beat of each place, from the head on
  count_t length_of[NUMBERS];
  number_t entry_number[PLACES+1];
  count_t entry_beat[PLACES+1];
  logic [PLACES-1:0] entry_ok;

  for (genvar read = 0; read < NUMBERS; read++) begin : gen_length
    assign length_of[read] = expected_of(number_t'(read));
  end

  assign entry_number[0] = reads_taken_q;
  assign entry_beat[0] = sent_q;

  for (genvar place = 0; place < PLACES; place++) begin : gen_entry
    number_t read;
    count_t beat;
    count_t length;
    logic read_closed;

    assign read = entry_number[place];
    assign beat = entry_beat[place];
    assign length = length_of[read];
    assign read_closed = number_t'(read - reads_freed_q) < closed;
    assign entry_ok[place] = !entry_valid[place] || (entry_read[place] == READ_ID_W'(read) &&
        (read_closed ? (beat < length && entry_last[place] == (beat + 1'b1 == length)) :
                       (read == reads_closed_q &&
                        entry_last[place] == (beat + 1'b1 == count_t'(SECTOR_BEATS)) &&
                        (entry_last[place] || beat + 1'b1 < length ||
                         (place == PENDING_PLACE && beat + 1'b1 == length)))));
    assign entry_number[place+1] = read + number_t'(entry_valid[place] && entry_last[place]);
    assign entry_beat[place+1] = !entry_valid[place] ? beat : entry_last[place] ? '0 : beat + 1'b1;
  end

  assign entries_ok = &entry_ok && (entry_number[PLACES] == reads_closed_q ?
      entry_beat[PLACES] == open_emitted :
      (entry_number[PLACES] == reads_closed_q + 1'b1 && u_out.complete &&
       entry_beat[PLACES] == '0));

  always_comb begin
    if (rst_n) begin
      l_entries : assert (entries_ok);
      l_sent : assert (sent_q < count_t'(SECTOR_BEATS));
      l_fifo :
      assert ((u_out.head_valid || u_out.u_fifo.memory_count == '0) &&
              u_out.u_fifo.memory_count <= QUEUE_COUNT_W'(QUEUE_DEPTH) &&
              u_out.u_fifo.write_ptr ==
              u_out.u_fifo.read_ptr + QUEUE_PTR_W'(u_out.u_fifo.memory_count));
    end
  end

`ifdef BRD_FORMAL_EQ_COVER
  number_t done_read;
  logic done_found;

  assign done_read = reads_taken_q;
  assign done_found = ref_known_q[done_read] && ref_found_q[done_read];

  always_comb begin
    if (rst_n) begin
`ifdef BRD_FORMAL_EQ_COVER_REUSE
      // Too deep for the other covers' task, so it has a task of its own
      c_slot_reuse : cover (sector_done && ref_reused_q[done_read]);
`else
      c_sync_miss : cover (sector_done && !done_found && done_read != reads_ended_q);
      c_full_sector : cover (sector_done && done_found && sent_q == count_t'(SECTOR_BEATS - 1));
      c_short_read :
      cover (sector_done && done_found && data_samples(
             beats_of(done_read), ref_mark_q[done_read], ref_offset_q[done_read]) <
             DATA_W'(N_BITS));
      c_mark_at_end :
      cover (sector_done && done_found && ref_mark_q[done_read] + 1'b1 == beats_of(done_read) &&
             ref_offset_q[done_read] == 3'd7);
      c_length_error :
      cover (sector_done && ref_length_error_q[done_read] && done_read != reads_ended_q);
      c_reuse_start : cover (s_first && slot_used_q[ref_slot_q]);
`endif
    end
  end
`endif
`endif

`ifdef BRD_FORMAL_EQ_HANDSHAKE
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
