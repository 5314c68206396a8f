// Sector order proof of brd_term
module brd_formal_term_order
  import brd_pkg::*;
(
    input logic                 clk,
    input logic                 in_term_ready_valid,
    input tag_t                 in_term_ready_tag,
    input logic                 in_term_ready_length_error,
    input logic                 out_term_ready,
    input decode_regs_t         out_term_regs,
    input logic                 out_sched_staging_free,
    input logic                 choose_done,
    input logic                 choose_beat,
    input issue_cmd_t           choose_ctx,
    input gf_t          [P-1:0] choose_hd_old,
    input gf_t          [P-1:0] choose_hd_new
);

  typedef logic [1:0] count_t;

  // Reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  buf_t in_term_ready_buffer;
  logic term_sched_start;
  buf_t term_sched_buffer;
  logic term_sched_continue;
  logic term_sched_stop;
  logic term_vnu_start;
  msg_t term_vnu_offset;
  logic term_out_valid;
  sector_result_t term_out_result;
  logic term_out_decode_active;

  logic sched_term_iter_done;
  logic vnu_hd_valid;
  issue_cmd_t vnu_hd_ctx;
  gf_t [P-1:0] vnu_hd_old;
  gf_t [P-1:0] vnu_hd_new;
  logic iteration_running;
  logic staging_wait;

  brd_term u_term (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .in_term_load_valid        (1'b0),
      .in_term_load_buffer       ('0),
      .in_term_load_first        (1'b0),
      .in_term_load_column       ('0),
      .in_term_load_offset       ('0),
      .in_term_load_hd           ('0),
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

  brd_formal_decoder_model u_decoder (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .term_sched_start      (term_sched_start),
      .term_sched_continue   (term_sched_continue),
      .out_sched_staging_free(out_sched_staging_free),
      .choose_done           (choose_done),
      .choose_beat           (choose_beat),
      .choose_ctx            (choose_ctx),
      .choose_hd_old         (choose_hd_old),
      .choose_hd_new         (choose_hd_new),
      .sched_term_iter_done  (sched_term_iter_done),
      .vnu_hd_valid          (vnu_hd_valid),
      .vnu_hd_ctx            (vnu_hd_ctx),
      .vnu_hd_old            (vnu_hd_old),
      .vnu_hd_new            (vnu_hd_new),
      .iteration_running     (iteration_running),
      .staging_wait          (staging_wait)
  );

  // Sector reports in buffer turn, each to a buffer whose result was taken
  logic result_take;
  buf_t next_buffer;
  buf_t oldest_buffer;
  count_t pending;
  logic [NUM_CH_BUF-1:0] buffer_busy;
  logic next_busy;
  tag_t [NUM_CH_BUF-1:0] sector_tag;
  logic [NUM_CH_BUF-1:0] sector_length_error;

  assign result_take = rst_n && term_out_valid && out_term_ready;
  assign in_term_ready_buffer = next_buffer;

  always_comb begin
    next_busy = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (next_buffer == buf_t'(buffer)) next_busy = buffer_busy[buffer];
    end
  end

  m_ready_free_buffer :
  assume property (@(posedge clk) !in_term_ready_valid || (rst_n && !next_busy));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_buffer <= '0;
      oldest_buffer <= '0;
      pending <= '0;
      buffer_busy <= '0;
    end else begin
      if (in_term_ready_valid) begin
        next_buffer <= (next_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 : next_buffer + buf_t'(1);
      end
      if (result_take) begin
        oldest_buffer <= (oldest_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 : oldest_buffer + buf_t'(1);
      end
      pending <= pending + count_t'(in_term_ready_valid) - count_t'(result_take);
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        if (in_term_ready_valid && next_buffer == buf_t'(buffer)) begin
          buffer_busy[buffer] <= 1'b1;
        end else if (result_take && term_out_result.buffer == buf_t'(buffer)) begin
          buffer_busy[buffer] <= 1'b0;
        end
      end
    end
    if (in_term_ready_valid) begin
      sector_tag[next_buffer] <= in_term_ready_tag;
      sector_length_error[next_buffer] <= in_term_ready_length_error;
    end
  end

  // Result handshake rule
  logic held_valid;
  sector_result_t held_result;

  always_ff @(posedge clk) begin
    held_valid  <= rst_n && term_out_valid && !out_term_ready;
    held_result <= term_out_result;
  end

  // The term waits in its run state exactly while an iteration is running
  a_lemma_iteration :
  assert property (@(posedge clk)
      !rst_n || (2'(u_term.state) == 2'd1) ==
      (iteration_running || term_sched_start || term_sched_continue));

  // Two proofs share this wrapper, the order of the sectors and, with
  // BRD_FORMAL_TERM_BOUNDS, the handshake and bounds of the attempts. Apart
  // they close in a few minutes each, together not in ten.
`ifndef BRD_FORMAL_TERM_BOUNDS
  // Units never read a tag, so every bit takes the path of bit 0 and a free
  // bit 0 shows any sector lost, repeated or swapped
  a_result_has_sector :
  assert property (@(posedge clk) !result_take || pending != '0);

  a_result_buffer :
  assert property (@(posedge clk) !result_take || term_out_result.buffer == oldest_buffer);

  a_result_tag :
  assert property (@(posedge clk)
      !result_take || term_out_result.tag[0] == sector_tag[oldest_buffer][0]);

  a_result_length_error :
  assert property (@(posedge clk)
      !result_take || term_out_result.length_error == sector_length_error[oldest_buffer]);

  a_result_held :
  assert property (@(posedge clk)
      !(rst_n && held_valid) || (term_out_valid && term_out_result == held_result));

  // Induction lemmas: what the unit holds for each sector
  buf_t after_oldest;

  assign after_oldest = (oldest_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 : oldest_buffer + buf_t'(1);

  for (genvar buffer = 0; buffer < NUM_CH_BUF; buffer++) begin : gen_lemma
    a_lemma_sector :
    assert property (@(posedge clk)
        !(rst_n && buffer_busy[buffer]) ||
        (u_term.sector_tag[buffer][0] == sector_tag[buffer][0] &&
         u_term.sector_length_error[buffer] == sector_length_error[buffer]));

    a_lemma_loaded :
    assert property (@(posedge clk) !(rst_n && u_term.sector_loaded[buffer]) || buffer_busy[buffer]);
  end

  // Busy buffers run from the oldest, in turn, up to the next one reported
  logic [NUM_CH_BUF-1:0] busy_expected;
  logic [2:0] next_expected;

  always_comb begin
    next_expected = 3'(oldest_buffer) + 3'(pending);
    if (next_expected >= 3'(NUM_CH_BUF)) next_expected = next_expected - 3'(NUM_CH_BUF);
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      logic [2:0] distance;
      distance = 3'(buffer) + 3'(NUM_CH_BUF) - 3'(oldest_buffer);
      if (distance >= 3'(NUM_CH_BUF)) distance = distance - 3'(NUM_CH_BUF);
      busy_expected[buffer] = distance < 3'(pending);
    end
  end

  a_lemma_pending :
  assert property (@(posedge clk)
      !rst_n || (int'(oldest_buffer) < NUM_CH_BUF && buffer_busy == busy_expected &&
                 3'(next_buffer) == next_expected));

  // An attempt runs only on the oldest sector, with the result register empty
  logic term_decoding;
  logic decoded_loaded;
  logic result_loaded;

  assign term_decoding = 2'(u_term.state) != 2'd0;

  always_comb begin
    decoded_loaded = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (u_term.sector_buffer == buf_t'(buffer)) decoded_loaded = u_term.sector_loaded[buffer];
    end
    result_loaded = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (term_out_result.buffer == buf_t'(buffer)) result_loaded = u_term.sector_loaded[buffer];
    end
  end

  a_lemma_decoding :
  assert property (@(posedge clk) !(rst_n && term_decoding) || (!term_out_valid && decoded_loaded));

  // A reported sector on its way to the loaded flags holds nothing else yet.
  // The length is that of the load pipeline, and a wrong value makes the
  // proof fail, never pass.
  localparam int DONE_DELAY = 10;

  for (genvar stage = 0; stage < DONE_DELAY; stage++) begin : gen_done
    logic stage_busy;
    logic stage_loaded;
    buf_t stage_buffer;

    assign stage_buffer = u_term.u_load.done_buffer_pipe[stage];

    always_comb begin
      stage_busy   = 1'b0;
      stage_loaded = 1'b0;
      for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
        if (stage_buffer == buf_t'(buffer)) begin
          stage_busy   = buffer_busy[buffer];
          stage_loaded = u_term.sector_loaded[buffer];
        end
      end
    end

    a_lemma_done :
    assert property (@(posedge clk)
        !(rst_n && u_term.u_load.done_valid_pipe[stage]) ||
        (stage_busy && !stage_loaded && !(term_out_valid && term_out_result.buffer == stage_buffer)));
  end

  a_lemma_turn :
  assert property (@(posedge clk)
      !rst_n || u_term.sector_buffer == (term_out_valid ? after_oldest : oldest_buffer));

  a_lemma_result :
  assert property (@(posedge clk)
      !(rst_n && term_out_valid) ||
      (pending != '0 && term_out_result.buffer == oldest_buffer &&
       term_out_result.tag[0] == sector_tag[oldest_buffer][0] &&
       term_out_result.length_error == sector_length_error[oldest_buffer] && !result_loaded));

  // Reachability: four results and a zero-syndrome skip
  c_fourth_result :
  cover property (@(posedge clk) result_take && oldest_buffer == buf_t'(NUM_CH_BUF - 1));

  c_zero_syndrome :
  cover property (@(posedge clk) result_take && !term_out_result.from_staging);
`else
  // Every stop decision comes within SETTLE_BOUND cycles of the end of its
  // iteration. The decoder model ends an iteration LAST_BEAT_TO_DONE cycles
  // or more after its last hard-decision beat, as brd_sched does.
  localparam int SETTLE_BOUND = 12;

  logic [  SETTLE_BOUND:0] done_history;
  logic [SETTLE_BOUND-1:0] decision_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_history <= '0;
      decision_history <= '0;
    end else begin
      done_history <= {done_history[SETTLE_BOUND-1:0], sched_term_iter_done};
      decision_history <= {
        decision_history[SETTLE_BOUND-2:0], term_sched_continue || term_sched_stop
      };
    end
  end

  a_settle_bound :
  assert property (@(posedge clk) !(rst_n && done_history[SETTLE_BOUND]) || decision_history != '0);

  // Handshake toward brd_sched, which sched_hazard and sched_contract assume
  logic start_ok;
  logic decision_ok;

  brd_formal_term_handshake u_handshake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .term_sched_start    (term_sched_start),
      .term_sched_buffer   (term_sched_buffer),
      .term_sched_continue (term_sched_continue),
      .term_sched_stop     (term_sched_stop),
      .sched_term_iter_done(sched_term_iter_done),
      .start_ok            (start_ok),
      .decision_ok         (decision_ok)
  );

  a_start_idle :
  assert property (@(posedge clk) start_ok);

  a_decision :
  assert property (@(posedge clk) decision_ok);

  // sched_hazard assumes the buffer in range in every cycle
  a_buffer_range :
  assert property (@(posedge clk) !rst_n || int'(term_sched_buffer) < NUM_CH_BUF);

  // No hard-decision beat while a result is offered, which out_order assumes
  a_result_quiet :
  assert property (@(posedge clk) !(rst_n && term_out_valid) || (!iteration_running && !vnu_hd_valid));

  // Attempts of a sector and their iterations, against the registers sampled
  // when the sector is taken. A sector ends with the offer of its result.
  logic valid_q;
  logic result_offer;
  decode_regs_t regs_q;
  decode_regs_t sampled;
  logic [1:0] attempts;
  iter_t iterations_seen;
  iter_t limit_now;

  assign result_offer = rst_n && term_out_valid && !valid_q;
  assign limit_now = (attempts == 2'd2) ? sampled.retry_limit : sampled.limit;

  always_ff @(posedge clk) begin
    regs_q <= out_term_regs;
    if (!rst_n) begin
      valid_q <= 1'b0;
      attempts <= '0;
      iterations_seen <= '0;
    end else begin
      valid_q <= term_out_valid;
      if (result_offer) begin
        attempts <= '0;
      end else if (term_sched_start) begin
        attempts <= attempts + 2'd1;
      end
      if (term_sched_start) begin
        iterations_seen <= '0;
      end else if (sched_term_iter_done) begin
        iterations_seen <= iterations_seen + iter_t'(1);
      end
    end
    if (term_sched_start && attempts == '0) sampled <= regs_q;
  end

  // A second attempt only when retry was enabled, and never a third
  a_one_retry :
  assert property (@(posedge clk)
      !(rst_n && term_sched_start) || attempts == '0 || (attempts == 2'd1 && sampled.retry_enable));

  // Another iteration only below the sampled limit. A limit of 0, which the
  // registers refuse, runs to the largest count.
  a_iteration_limit :
  assert property (@(posedge clk)
      !(rst_n && term_sched_continue) ||
      (iterations_seen < limit_now || limit_now == '0) && iterations_seen != '1);

  // The final stop offers the result in the same cycle, any other stop is
  // followed by the retry start
  logic stop_q;
  logic offer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q  <= 1'b0;
      offer_q <= 1'b0;
    end else begin
      stop_q  <= term_sched_stop;
      offer_q <= result_offer;
    end
  end

  a_stop_result :
  assert property (@(posedge clk) !(rst_n && stop_q) || offer_q || term_sched_start);

  // Induction lemmas for the handshake and the attempt counts
  logic [1:0] term_state;

  assign term_state = 2'(u_term.state);

  a_lemma_result_idle :
  assert property (@(posedge clk) !(rst_n && term_out_valid) || term_state == 2'd0);

  a_lemma_buffer :
  assert property (@(posedge clk)
      !rst_n || (int'(u_term.sector_buffer) < NUM_CH_BUF &&
                 (!term_sched_start || term_sched_buffer == u_term.sector_buffer)));

  a_lemma_running :
  assert property (@(posedge clk)
      !rst_n || u_handshake.running == (term_state == 2'd0 ? term_sched_stop :
                            term_state == 2'd1 ? !term_sched_start : 1'b1));

  a_lemma_deciding :
  assert property (@(posedge clk)
      !rst_n || u_handshake.deciding == (term_state == 2'd2 || term_sched_continue || term_sched_stop));

  a_lemma_attempts :
  assert property (@(posedge clk)
      !rst_n || (term_state == 2'd0 ? (attempts == '0 || result_offer) :
                 term_state == 2'd3 ? attempts == 2'd1 :
                 2'(attempts) + 2'(term_sched_start) == 2'(u_term.attempt_retry) + 2'd1));

  a_lemma_iterations :
  assert property (@(posedge clk)
      !(rst_n && term_state != 2'd0 && !term_sched_start) || iterations_seen == u_term.iteration);

  a_lemma_limit :
  assert property (@(posedge clk)
      !(rst_n && term_state == 2'd1) ||
      ((u_term.iteration < u_term.attempt_limit || u_term.attempt_limit == '0) &&
       u_term.iteration != '1));

  a_lemma_settle_limit :
  assert property (@(posedge clk)
      !(rst_n && term_state == 2'd2) ||
      u_term.iteration <= u_term.attempt_limit || u_term.attempt_limit == '0);

  a_lemma_sampled :
  assert property (@(posedge clk)
      !(rst_n && term_state != 2'd0 && !(term_sched_start && attempts == '0)) ||
      (u_term.retry_enable == sampled.retry_enable && u_term.retry_limit == sampled.retry_limit &&
       u_term.attempt_limit == (u_term.attempt_retry ? sampled.retry_limit : sampled.limit)));

  // Reachability: a retried sector and a stop at the limit
  c_retry :
  cover property (@(posedge clk) result_take && term_out_result.retry);

  c_limit :
  cover property (@(posedge clk)
      result_take && !term_out_result.converged && term_out_result.iterations == iter_t'(2));
`endif

endmodule
