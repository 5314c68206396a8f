// Loop error order of brd_eq_nco with a free timing error stream
module brd_formal_eq_loop
  import brd_eq_pkg::*;
  import brd_eq_formal_cfg_pkg::*;
(
    input logic                                                 clk,
    input brd_eq_params_t  [      READ_SLOTS-1:0]               in_units_params,
    input logic                                                 in_nco_valid,
    input logic            [SAMPLES_PER_BEAT-1:0][   ADC_W-1:0] in_nco_samples,
    input brd_eq_in_ctrl_t                                      in_nco_ctrl,
    input logic                                                 ted_nco_valid,
    input logic            [       READ_ID_W-1:0]               ted_nco_read,
    input logic            [          BEAT_W-1:0]               ted_nco_beat,
    input logic signed     [            TE_W-1:0]               ted_nco_error,
    input logic                                                 zps_nco_valid,
    input logic            [       READ_ID_W-1:0]               zps_nco_read,
    input logic signed     [          FREQ_W-1:0]               zps_nco_freq,
    input logic signed     [        PERIOD_W-1:0]               zps_nco_phase,
    input logic                                                 lms_nco_resolved,
    input logic                                                 out_nco_ready,
    input logic                                                 watch_pick
);

  localparam int U_W = TE_W + 1;
  localparam int QUEUE_PTR_W = $clog2(D_T);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic nco_in_ready;
  logic nco_out_issue;
  logic nco_interp_valid;
  brd_eq_beat_t nco_interp_beat;
  logic [SAMPLES_PER_BEAT-1:0][INTERP_TAPS-1:0][ADC_W-1:0] nco_interp_taps;
  logic [SAMPLES_PER_BEAT-1:0][PHASE_W-1:0] nco_interp_phase;

  brd_eq_nco #(
      .ADC_W      (ADC_W),
      .INTERP_TAPS(INTERP_TAPS)
  ) u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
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

  // Timing detector rule. While the loop is set up for a read or runs it,
  // every error that carries the read's slot is an error of that read, of a
  // beat already issued, and the errors come in beat order, one a beat.
  // Errors of other slots, and every error while the loop is idle, are free.
  logic loop_busy;
  logic own_error;
  logic [BEAT_W-1:0] issued_q;
  logic [BEAT_W-1:0] next_error_q;

  // The loop states are compared by their encoding (LOOP_IDLE 0, LOOP_RUN 2),
  // because the frontend does not reach an enum constant of u_nco by its name.
  assign loop_busy = u_nco.loop_state != 2'd0;
  assign own_error = ted_nco_valid && loop_busy && ted_nco_read == u_nco.loop_read;

  always_ff @(posedge clk) begin
    if (!rst_n || u_nco.flush) begin
      issued_q     <= '0;
      next_error_q <= '0;
    end else begin
      issued_q     <= issued_q + BEAT_W'(u_nco.issue_beat);
      next_error_q <= next_error_q + BEAT_W'(own_error);
    end
  end

  // A read of READ_BEATS_MAX input beats forms fewer than 2^BEAT_W - 1
  // beats, since T >= 15/16, so the beat counters never wrap.
  always_comb begin
    if (rst_n) begin
      m_beat_range : assume (u_nco.loop_beat != '1);
      m_error_order : assume (!own_error || (ted_nco_beat == next_error_q &&
                                             ted_nco_beat < issued_q));
    end
  end

  // Watched error, picked by a free input at the port
  logic watch_taken_q;
  logic watch_own_q;
  logic watch_stage_q;
  logic watch_live_q;
  logic watch_queued_q;
  logic [BEAT_W-1:0] watch_beat_q;
  logic signed [TE_W-1:0] watch_error_q;
  logic [QUEUE_PTR_W-1:0] watch_ptr_q;
  logic watch_now;
  logic loop_step;
  logic [BEAT_W-1:0] step_error_beat;
  logic watch_head;

  assign watch_now = ted_nco_valid && watch_pick && !watch_taken_q;
  assign loop_step = u_nco.loop_start && u_nco.te_needed;
  assign step_error_beat = u_nco.loop_beat - BEAT_W'(D_T);
  assign watch_head = watch_queued_q && u_nco.queue_rd_ptr == watch_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_taken_q  <= 1'b0;
      watch_own_q    <= 1'b0;
      watch_stage_q  <= 1'b0;
      watch_live_q   <= 1'b0;
      watch_queued_q <= 1'b0;
    end else begin
      watch_stage_q <= watch_now;
      if (watch_now) begin
        watch_taken_q <= 1'b1;
        watch_own_q   <= own_error;
        watch_beat_q  <= ted_nco_beat;
        watch_error_q <= ted_nco_error;
      end
      if (u_nco.flush) begin
        watch_live_q   <= 1'b0;
        watch_queued_q <= 1'b0;
      end else begin
        if (watch_now) begin
          watch_live_q <= own_error;
        end
        if (watch_stage_q && u_nco.queue_push) begin
          watch_queued_q <= 1'b1;
          watch_ptr_q    <= u_nco.queue_wr_ptr;
        end else if (loop_step && watch_head) begin
          watch_queued_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Only errors of the loop's own read enter the queue
      a_own_read : assert (!(watch_stage_q && u_nco.queue_push) || watch_own_q);
      // The step into beat m takes the error of beat m - D_T
      a_error_used :
      assert (!(loop_step && watch_live_q && watch_beat_q == step_error_beat) ||
              (watch_head && u_nco.queue_head == -U_W'(watch_error_q)));
      // and no other error
      a_no_other : assert (!(loop_step && watch_head) || watch_beat_q == step_error_beat);
    end
  end

  // Lemmas: the queue holds the errors of the beats from the one the next
  // step takes up to the last one pushed, every beat in the loop is issued or
  // reserved, and the watched error waits at its place
  logic loop_run;
  logic own_registered;
  logic [BEAT_W-1:0] popped;

  assign loop_run = u_nco.loop_state == 2'd2;
  assign own_registered = u_nco.ted_valid_r && loop_run && u_nco.ted_read_r == u_nco.loop_read;
  assign popped = u_nco.queue_push_beat - BEAT_W'(u_nco.queue_count);

  always_comb begin
    if (rst_n) begin
      l_queue_count : assert (u_nco.queue_count <= (QUEUE_PTR_W + 1)'(D_T));
      l_queue_ptr :
      assert (u_nco.queue_wr_ptr == u_nco.queue_rd_ptr + QUEUE_PTR_W'(u_nco.queue_count));
      l_queue_head :
      assert (u_nco.queue_count == '0 ||
              u_nco.queue_head == u_nco.queue_entries[u_nco.queue_rd_ptr]);
      l_popped :
      assert (popped == (u_nco.loop_beat >= BEAT_W'(D_T) ? step_error_beat : '0) &&
              u_nco.queue_push_beat <= u_nco.loop_beat);
      l_idle :
      assert (loop_run || (u_nco.loop_beat == '0 && u_nco.queue_push_beat == '0 &&
                           u_nco.queue_count == '0 && issued_q == '0 &&
                           u_nco.loop_reserved == '0 && next_error_q == '0));
      l_next_error :
      assert (next_error_q == u_nco.queue_push_beat + BEAT_W'(own_registered) &&
              (!own_registered || u_nco.ted_beat_r == u_nco.queue_push_beat) &&
              next_error_q <= issued_q);
      l_issued :
      assert (issued_q == u_nco.issue_count && issued_q <= u_nco.loop_beat &&
              issued_q + BEAT_W'(u_nco.loop_reserved) == u_nco.loop_beat &&
              6'(u_nco.loop_reserved) == 6'(u_nco.fifo_count) + 6'(u_nco.loop_valid_l1) +
              6'(u_nco.loop_valid_l2) + 6'(u_nco.loop_valid_l3) + 6'(u_nco.loop_valid_l4) &&
              u_nco.loop_reserved <= 4'd8);
      l_watch_taken : assert (watch_taken_q || !(watch_stage_q || watch_live_q || watch_queued_q));
      l_watch_stage :
      assert (!(watch_stage_q && watch_live_q) ||
              (own_registered && u_nco.ted_beat_r == watch_beat_q &&
               u_nco.ted_error_r == watch_error_q));
      l_watch_pushed :
      assert (!(watch_live_q && !watch_stage_q) ||
              (watch_beat_q < u_nco.queue_push_beat &&
               watch_queued_q == (watch_beat_q >= popped)));
      l_watch_queued :
      assert (!watch_queued_q ||
              (watch_live_q && !watch_stage_q &&
               watch_ptr_q == u_nco.queue_rd_ptr + QUEUE_PTR_W'(watch_beat_q - popped) &&
               u_nco.queue_entries[watch_ptr_q] == -U_W'(watch_error_q)));
    end
  end

`ifdef BRD_FORMAL_EQ_COVER
  always_comb begin
    if (rst_n) begin
      c_error_used : cover (loop_step && watch_live_q && watch_beat_q == step_error_beat);
      c_other_read : cover (watch_stage_q && !watch_own_q && u_nco.loop_state == 2'd2);
    end
  end
`endif

endmodule
