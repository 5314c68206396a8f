// Assertions on brd_term: stop handshake, syndromes and counts, and one
// result per loaded sector in buffer order
//
// The checker keeps the channel hard decisions of every buffer and the hard
// decisions of the running attempt, and recomputes their syndromes with the
// plain formula of the code at every attempt start and stop decision.
module brd_term_checker
  import brd_pkg::*;
  import brd_code_pkg::*;
  import brd_gf_pkg::*;
#(
    localparam int CHECK_COUNT_W = $clog2(M + 1)
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         in_term_load_valid,
    input buf_t                                                         in_term_load_buffer,
    input logic                                                         in_term_load_first,
    input col_t                                                         in_term_load_column,
    input row_t                                                         in_term_load_offset,
    input gf_t            [              1:0]                           in_term_load_hd,
    input logic                                                         in_term_ready_valid,
    input buf_t                                                         in_term_ready_buffer,
    input tag_t                                                         in_term_ready_tag,
    input logic                                                         in_term_ready_length_error,
    input logic                                                         vnu_hd_valid,
    input issue_cmd_t                                                   vnu_hd_ctx,
    input gf_t            [            P-1:0]                           vnu_hd_old,
    input gf_t            [            P-1:0]                           vnu_hd_new,
    input logic                                                         term_sched_start,
    input buf_t                                                         term_sched_buffer,
    input logic                                                         sched_term_iter_done,
    input logic                                                         term_sched_continue,
    input logic                                                         term_sched_stop,
    input logic                                                         term_vnu_start,
    input logic                                                         term_out_valid,
    input sector_result_t                                               term_out_result,
    input logic                                                         out_term_ready,
    input logic                                                         term_out_decode_active,
    input decode_regs_t                                                 out_term_regs,
    // Internal arrays and counts
    input gf_t            [   NUM_CH_BUF-1:0][      NB_ROWS-1:0][Z-1:0] load_array,
    input logic           [   NUM_CH_BUF-1:0][CHECK_COUNT_W-1:0]        load_count,
    input gf_t            [      NB_ROWS-1:0][       GROUPS-1:0][P-1:0] work_array,
    input logic           [CHECK_COUNT_W-1:0]                           work_count
);

  typedef gf_t syndrome_t[NB_ROWS][Z];

  function automatic gf_t coefficient(input int layer, input int column, input int row);
    return GF_EXP[(CODE_EXP_A[layer][column]+CODE_EXP_B[layer][column]*row)%15];
  endfunction

  function automatic int symbol_of(input int layer, input int column, input int row);
    return column * Z + (row + CODE_SHIFT[layer][column]) % Z;
  endfunction

  // Hard decisions
  gf_t channel_hd[NUM_CH_BUF][N];
  gf_t attempt_hd[N];

  function automatic void syndrome_of_channel(input int buffer, output syndrome_t value);
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int row = 0; row < Z; row++) begin
        gf_t sum;
        sum = '0;
        for (int column = 0; column < NB_COLS; column++) begin
          sum ^= gf_mul(coefficient(layer, column, row),
                        channel_hd[buffer][symbol_of(layer, column, row)]);
        end
        value[layer][row] = sum;
      end
    end
  endfunction

  function automatic void syndrome_of_attempt(output syndrome_t value);
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int row = 0; row < Z; row++) begin
        gf_t sum;
        sum = '0;
        for (int column = 0; column < NB_COLS; column++) begin
          sum ^= gf_mul(coefficient(layer, column, row), attempt_hd[symbol_of(layer, column, row)]);
        end
        value[layer][row] = sum;
      end
    end
  endfunction

  // Channel hard decisions from the ingest, erasures stay zero
  always_ff @(posedge clk) begin
    if (in_term_load_valid) begin
      int base;
      base = int'(in_term_load_column) * Z + int'(in_term_load_offset);
      if (in_term_load_first) begin
        for (int symbol = 0; symbol < N; symbol++) begin
          channel_hd[in_term_load_buffer][symbol] <= '0;
        end
      end
      channel_hd[in_term_load_buffer][base]   <= in_term_load_hd[0];
      channel_hd[in_term_load_buffer][base+1] <= in_term_load_hd[1];
    end
  end

  // Hard decisions of the attempt, and the old decisions seen on the stream
  logic stream_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_mismatch <= 1'b0;
    end else begin
      stream_mismatch <= 1'b0;
      if (term_sched_start) begin
        for (int symbol = 0; symbol < N; symbol++) begin
          attempt_hd[symbol] <= channel_hd[term_sched_buffer][symbol];
        end
      end
      if (vnu_hd_valid) begin
        for (int lane = 0; lane < P; lane++) begin
          int symbol;
          symbol = int'(vnu_hd_ctx.column) * Z +
              (P * int'(vnu_hd_ctx.group) + lane +
               CODE_SHIFT[int'(vnu_hd_ctx.layer)][int'(vnu_hd_ctx.column)]) % Z;
          if (attempt_hd[symbol] != vnu_hd_old[lane]) stream_mismatch <= 1'b1;
          attempt_hd[symbol] <= vnu_hd_new[lane];
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stream_mismatch)
  else $error("old hard decision on the stream differs from the last one seen");

  // Load syndrome at the attempt start, or at the result of a sector that is
  // not decoded
  logic load_checked;
  logic load_syndrome_ok;
  logic load_count_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_checked <= 1'b0;
      load_syndrome_ok <= 1'b1;
      load_count_ok <= 1'b1;
    end else begin
      load_checked <= 1'b0;
      if (term_sched_start || (term_out_valid && out_term_ready && !term_out_result.from_staging)) begin
        syndrome_t expected;
        int buffer;
        int nonzero;
        buffer = term_sched_start ? int'(term_sched_buffer) : int'(term_out_result.buffer);
        syndrome_of_channel(buffer, expected);
        load_checked <= 1'b1;
        load_syndrome_ok <= 1'b1;
        nonzero = 0;
        for (int layer = 0; layer < NB_ROWS; layer++) begin
          for (int row = 0; row < Z; row++) begin
            if (expected[layer][row] != '0) nonzero++;
            if (term_sched_start && load_array[buffer][layer][row] != expected[layer][row]) begin
              load_syndrome_ok <= 1'b0;
            end
          end
        end
        load_count_ok <= term_sched_start ? (nonzero != 0 && int'(load_count[buffer]) == nonzero) :
            nonzero == 0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) load_checked |-> load_syndrome_ok)
  else $error("load syndrome differs from the syndrome of the channel hard decisions");

  assert property (@(posedge clk) disable iff (!rst_n) load_checked |-> load_count_ok)
  else $error("load count wrong, or a sector with a nonzero syndrome left undecoded");

  // Working syndrome and count at every stop decision
  logic decision_checked;
  logic work_syndrome_ok;
  logic work_count_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_checked <= 1'b0;
      work_syndrome_ok <= 1'b1;
      work_count_ok <= 1'b1;
    end else begin
      decision_checked <= 1'b0;
      if (term_sched_continue || term_sched_stop) begin
        syndrome_t expected;
        int nonzero;
        syndrome_of_attempt(expected);
        decision_checked <= 1'b1;
        work_syndrome_ok <= 1'b1;
        nonzero = 0;
        for (int layer = 0; layer < NB_ROWS; layer++) begin
          for (int row = 0; row < Z; row++) begin
            if (work_array[layer][row/P][row%P] != '0) nonzero++;
            if (work_array[layer][row/P][row%P] != expected[layer][row]) work_syndrome_ok <= 1'b0;
          end
        end
        work_count_ok <= int'(work_count) == nonzero;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) decision_checked |-> work_count_ok)
  else $error("working count differs from the number of nonzero checks at a decision");

  assert property (@(posedge clk) disable iff (!rst_n) decision_checked |-> work_syndrome_ok)
  else $error("working syndrome differs from the syndrome of the attempt's hard decisions");

  // One decision per iteration
  logic deciding;
  logic attempt_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deciding <= 1'b0;
      attempt_running <= 1'b0;
    end else begin
      if (sched_term_iter_done) deciding <= 1'b1;
      if (term_sched_continue || term_sched_stop) deciding <= 1'b0;
      if (term_sched_start) attempt_running <= 1'b1;
      if (term_sched_stop) attempt_running <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_iter_done |-> attempt_running && !deciding)
  else $error("iteration done outside an attempt");

  assert property (@(posedge clk) disable iff (!rst_n)
      (term_sched_continue || term_sched_stop) |-> deciding && !(term_sched_continue && term_sched_stop))
  else $error("continue or stop without exactly one pending iteration");

  assert property (@(posedge clk) disable iff (!rst_n)
      term_sched_start |-> !attempt_running && term_vnu_start && term_out_decode_active)
  else $error("attempt start while one runs, or without the offset");

  assert property (@(posedge clk) disable iff (!rst_n) term_vnu_start |-> term_sched_start)
  else $error("offset sent without an attempt start");

  assert property (@(posedge clk) disable iff (!rst_n) int'(term_sched_buffer) < NUM_CH_BUF)
  else $error("attempt buffer %0d out of range", term_sched_buffer);

  // Decision within SETTLE_BOUND cycles of the iteration end, as term_order
  // proves it
  localparam int SETTLE_BOUND = 12;

  int settle_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_age <= 0;
    end else if (sched_term_iter_done) begin
      settle_age <= 1;
    end else if (term_sched_continue || term_sched_stop) begin
      settle_age <= 0;
    end else if (settle_age != 0) begin
      settle_age <= settle_age + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) settle_age <= SETTLE_BOUND)
  else $error("no decision %0d cycles after the iteration end", SETTLE_BOUND);

  // Iterations as sched_contract proves them on brd_sched: hard-decision
  // beats of layers 0 to 2 only between a start or continue and the done
  // pulse, which comes at least LAST_BEAT_TO_DONE cycles after the last beat
  localparam int LAST_BEAT_TO_DONE = LAT_MEM_WRITE + 2;

  logic iteration_open;
  int beat_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_open <= 1'b0;
      beat_age <= LAST_BEAT_TO_DONE;
    end else begin
      if (term_sched_start || term_sched_continue) begin
        iteration_open <= 1'b1;
      end else if (sched_term_iter_done) begin
        iteration_open <= 1'b0;
      end
      if (vnu_hd_valid) begin
        beat_age <= 1;
      end else if (beat_age < LAST_BEAT_TO_DONE) begin
        beat_age <= beat_age + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      vnu_hd_valid |-> iteration_open && int'(vnu_hd_ctx.layer) < NB_ROWS)
  else $error("hard-decision beat outside an iteration");

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_iter_done |-> !vnu_hd_valid && beat_age == LAST_BEAT_TO_DONE)
  else $error("iteration done %0d cycles after a hard-decision beat", beat_age);

  // Attempts of a sector against the registers sampled at its take: at most
  // one retry, and only when enabled, and no iteration past the limit. A
  // sector ends with the offer of its result.
  decode_regs_t regs_q;
  decode_regs_t sampled;
  int attempts;
  int iterations_seen;
  logic valid_q;
  logic result_offer;
  int limit_now;

  assign result_offer = term_out_valid && !valid_q;
  assign limit_now = (attempts == 2) ? int'(sampled.retry_limit) : int'(sampled.limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      attempts <= 0;
      iterations_seen <= 0;
    end else begin
      valid_q <= term_out_valid;
      if (result_offer) begin
        attempts <= 0;
      end else if (term_sched_start) begin
        attempts <= attempts + 1;
      end
      if (term_sched_start) begin
        iterations_seen <= 0;
      end else if (sched_term_iter_done) begin
        iterations_seen <= iterations_seen + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    regs_q <= out_term_regs;
    if (term_sched_start && attempts == 0) sampled <= regs_q;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      term_sched_start |-> attempts == 0 || (attempts == 1 && sampled.retry_enable))
  else $error("attempt %0d of one sector", attempts + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
      term_sched_continue |-> (iterations_seen < limit_now || limit_now == 0) &&
      iterations_seen < 31)
  else $error("iteration %0d started past the limit %0d", iterations_seen + 1, limit_now);

  // The final stop offers the result, any other one is followed by the retry
  // start, and no hard-decision beat arrives while a result is offered
  assert property (@(posedge clk) disable iff (!rst_n)
      term_sched_stop && !result_offer |=> term_sched_start)
  else $error("stop with neither a result nor a retry start");

  assert property (@(posedge clk) disable iff (!rst_n) term_out_valid |-> !vnu_hd_valid)
  else $error("hard-decision beat while a result is offered");

  // Results, one per loaded sector, in buffer order
  typedef struct packed {
    buf_t buffer;
    tag_t tag;
    logic length_error;
  } sector_t;

  sector_t loaded_queue[$];
  logic result_order_ok;
  logic result_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_queue.delete();
      result_checked  <= 1'b0;
      result_order_ok <= 1'b1;
    end else begin
      result_checked <= 1'b0;
      if (term_out_valid && out_term_ready) begin
        result_checked <= 1'b1;
        if (loaded_queue.size() == 0) begin
          result_order_ok <= 1'b0;
        end else begin
          sector_t expected;
          expected = loaded_queue.pop_front();
          result_order_ok <= expected.buffer == term_out_result.buffer &&
              expected.tag == term_out_result.tag &&
              expected.length_error == term_out_result.length_error;
        end
      end
      if (in_term_ready_valid) begin
        loaded_queue.push_back('{buffer: in_term_ready_buffer, tag: in_term_ready_tag,
                               length_error: in_term_ready_length_error});
      end
    end
  end

  buf_t next_ready_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ready_buffer <= '0;
    end else if (in_term_ready_valid) begin
      next_ready_buffer <= buf_t'((int'(in_term_ready_buffer) + 1) % NUM_CH_BUF);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      in_term_ready_valid |-> in_term_ready_buffer == next_ready_buffer)
  else $error("sector loaded out of buffer order");

  assert property (@(posedge clk) disable iff (!rst_n) result_checked |-> result_order_ok)
  else $error("result does not match the next loaded sector");

  assert property (@(posedge clk) disable iff (!rst_n)
      term_out_valid && !out_term_ready |=> term_out_valid && $stable(
      term_out_result
  ))
  else $error("result withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      term_out_valid |-> (term_out_result.converged == (term_out_result.unsatisfied == '0)) &&
          (term_out_result.from_staging == (term_out_result.iterations != '0)))
  else $error("result fields inconsistent");

  // Cover points
  // The state before the first reset is random, so an attempt must have been
  // started since a reset, and the sample taken at an earlier clock edge, for
  // the reset to count as one under decoding. Plain always blocks keep the
  // initial value of the edge count in Verilator.
  logic attempt_seen;
  logic decoding_q;
  int clock_edges;

  initial clock_edges = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) attempt_seen <= 1'b0;
    else if (term_sched_start) attempt_seen <= 1'b1;
  end

  always @(posedge clk) begin
    clock_edges <= clock_edges + 1;
    decoding_q  <= rst_n && attempt_seen && term_out_decode_active;
  end

  c_reset_decoding :
  cover property (@(posedge clk) clock_edges > 0 && !rst_n && decoding_q);

  c_retry_start :
  cover property (@(posedge clk) disable iff (!rst_n) term_sched_start && $past(term_sched_stop));

  c_zero_syndrome_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      term_out_valid && out_term_ready && !term_out_result.from_staging &&
      !term_out_result.length_error);

endmodule
