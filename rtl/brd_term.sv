// Termination control. Loaded sectors are taken in buffer order. A sector
// with a zero load syndrome is reported at once, any other one starts an
// attempt with the working syndrome copied from its load syndrome and the
// registers sampled in that cycle. At every iteration end we wait for the
// hard-decision updates to drain, then stop on a zero count or the limit and
// retry once from the channel values when the first attempt failed.
module brd_term
  import brd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_term_load_valid,
    input  buf_t                   in_term_load_buffer,
    input  logic                   in_term_load_first,
    input  col_t                   in_term_load_column,
    input  row_t                   in_term_load_offset,
    input  gf_t            [  1:0] in_term_load_hd,
    input  logic                   in_term_ready_valid,
    input  buf_t                   in_term_ready_buffer,
    input  tag_t                   in_term_ready_tag,
    input  logic                   in_term_ready_length_error,
    input  logic                   vnu_hd_valid,
    input  issue_cmd_t             vnu_hd_ctx,
    input  gf_t            [P-1:0] vnu_hd_old,
    input  gf_t            [P-1:0] vnu_hd_new,
    input  decode_regs_t           out_term_regs,
    output logic                   term_sched_start,
    output buf_t                   term_sched_buffer,
    input  logic                   sched_term_iter_done,
    output logic                   term_sched_continue,
    output logic                   term_sched_stop,
    output logic                   term_vnu_start,
    output msg_t                   term_vnu_offset,
    output logic                   term_out_valid,
    output sector_result_t         term_out_result,
    input  logic                   out_term_ready,
    output logic                   term_out_decode_active
);

  localparam int CHECK_COUNT_W = $clog2(M + 1);
  localparam iter_t ITER_MAX = '1;

  if (CHECK_COUNT_W > UNSAT_W) begin : gen_bad_count
    $error("brd_term: %0d checks do not fit the unsatisfied field", M);
  end

  typedef logic [CHECK_COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    SETTLE,
    RETRY
  } state_t;

  state_t state;

  // Sectors
  logic [NUM_CH_BUF-1:0] sector_loaded;
  tag_t [NUM_CH_BUF-1:0] sector_tag;
  logic [NUM_CH_BUF-1:0] sector_length_error;
  buf_t sector_buffer;
  logic load_done_valid;
  buf_t load_done_buffer;
  gf_t [NB_ROWS-1:0][Z-1:0] select_syndrome;
  count_t select_count;

  // Attempt
  logic retry_enable;
  msg_t retry_offset;
  iter_t retry_limit;
  logic attempt_retry;
  iter_t attempt_limit;
  iter_t iteration;
  logic copy_valid;
  count_t work_count;
  logic work_busy;
  logic take;
  logic stop_now;
  logic retry_now;

  brd_term_load u_load (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_term_load_valid  (in_term_load_valid),
      .in_term_load_buffer (in_term_load_buffer),
      .in_term_load_first  (in_term_load_first),
      .in_term_load_column (in_term_load_column),
      .in_term_load_offset (in_term_load_offset),
      .in_term_load_hd     (in_term_load_hd),
      .in_term_ready_valid (in_term_ready_valid),
      .in_term_ready_buffer(in_term_ready_buffer),
      .load_done_valid     (load_done_valid),
      .load_done_buffer    (load_done_buffer),
      .select_buffer       (sector_buffer),
      .select_syndrome     (select_syndrome),
      .select_count        (select_count)
  );

  brd_term_work u_work (
      .clk          (clk),
      .rst_n        (rst_n),
      .vnu_hd_valid (vnu_hd_valid),
      .vnu_hd_ctx   (vnu_hd_ctx),
      .vnu_hd_old   (vnu_hd_old),
      .vnu_hd_new   (vnu_hd_new),
      .copy_valid   (copy_valid),
      .copy_syndrome(select_syndrome),
      .copy_count   (select_count),
      .work_count   (work_count),
      .work_busy    (work_busy)
  );

  // Sector bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_tag <= '0;
      sector_length_error <= '0;
    end else if (in_term_ready_valid) begin
      sector_tag[in_term_ready_buffer] <= in_term_ready_tag;
      sector_length_error[in_term_ready_buffer] <= in_term_ready_length_error;
    end
  end

  // Next sector in buffer order
  logic next_loaded;
  tag_t next_tag;
  logic next_length_error;

  always_comb begin
    next_loaded = 1'b0;
    next_tag = '0;
    next_length_error = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (sector_buffer == buf_t'(buffer)) begin
        next_loaded = sector_loaded[buffer];
        next_tag = sector_tag[buffer];
        next_length_error = sector_length_error[buffer];
      end
    end
  end

  // A sector is taken when no attempt runs and the result register is free
  assign take = state == IDLE && next_loaded && !term_out_valid;
  assign copy_valid = (take && select_count != '0) || state == RETRY;

  // The registers refuse a limit of 0, and the stop at 31 bounds an attempt
  // even then
  assign stop_now = work_count == '0 || iteration == attempt_limit || iteration == ITER_MAX;
  assign retry_now = work_count != '0 && !attempt_retry && retry_enable;

  // Attempt control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      sector_loaded <= '0;
      sector_buffer <= '0;
      retry_enable <= 1'b0;
      retry_offset <= '0;
      retry_limit <= '0;
      attempt_retry <= 1'b0;
      attempt_limit <= '0;
      iteration <= '0;
      term_sched_start <= 1'b0;
      term_sched_buffer <= '0;
      term_sched_continue <= 1'b0;
      term_sched_stop <= 1'b0;
      term_vnu_start <= 1'b0;
      term_vnu_offset <= '0;
      term_out_valid <= 1'b0;
      term_out_result <= '0;
      term_out_decode_active <= 1'b0;
    end else begin
      term_sched_start <= 1'b0;
      term_sched_continue <= 1'b0;
      term_sched_stop <= 1'b0;
      term_vnu_start <= 1'b0;

      if (load_done_valid) sector_loaded[load_done_buffer] <= 1'b1;

      if (term_out_valid && out_term_ready) term_out_valid <= 1'b0;

      case (state)
        IDLE: begin
          if (take) begin
            retry_enable <= out_term_regs.retry_enable;
            retry_offset <= out_term_regs.retry_offset;
            retry_limit  <= out_term_regs.retry_limit;
            if (select_count == '0) begin
              term_out_valid <= 1'b1;
              term_out_result.buffer <= sector_buffer;
              term_out_result.tag <= next_tag;
              term_out_result.converged <= 1'b1;
              term_out_result.iterations <= '0;
              term_out_result.unsatisfied <= '0;
              term_out_result.retry <= 1'b0;
              term_out_result.length_error <= next_length_error;
              term_out_result.from_staging <= 1'b0;
              sector_loaded[sector_buffer] <= 1'b0;
              sector_buffer <= (sector_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 :
                  sector_buffer + buf_t'(1);
            end else begin
              state <= RUN;
              attempt_retry <= 1'b0;
              attempt_limit <= out_term_regs.limit;
              iteration <= '0;
              term_sched_start <= 1'b1;
              term_sched_buffer <= sector_buffer;
              term_vnu_start <= 1'b1;
              term_vnu_offset <= out_term_regs.offset;
              term_out_decode_active <= 1'b1;
            end
          end
        end

        RUN: begin
          if (sched_term_iter_done) begin
            state <= SETTLE;
            iteration <= iteration + iter_t'(1);
          end
        end

        // Every hard-decision update of the iteration is in the array and
        // the count once the update pipeline is empty
        SETTLE: begin
          if (!work_busy) begin
            if (!stop_now) begin
              state <= RUN;
              term_sched_continue <= 1'b1;
            end else begin
              term_sched_stop <= 1'b1;
              if (retry_now) begin
                state <= RETRY;
              end else begin
                state <= IDLE;
                term_out_valid <= 1'b1;
                term_out_result.buffer <= sector_buffer;
                term_out_result.tag <= next_tag;
                term_out_result.converged <= work_count == '0;
                term_out_result.iterations <= iteration;
                term_out_result.unsatisfied <= UNSAT_W'(work_count);
                term_out_result.retry <= attempt_retry;
                term_out_result.length_error <= next_length_error;
                term_out_result.from_staging <= 1'b1;
                term_out_decode_active <= 1'b0;
                sector_loaded[sector_buffer] <= 1'b0;
                sector_buffer <= (sector_buffer == buf_t'(NUM_CH_BUF - 1)) ? '0 :
                    sector_buffer + buf_t'(1);
              end
            end
          end
        end

        // The stop has reached brd_sched, the second attempt starts
        RETRY: begin
          state <= RUN;
          attempt_retry <= 1'b1;
          attempt_limit <= retry_limit;
          iteration <= '0;
          term_sched_start <= 1'b1;
          term_sched_buffer <= sector_buffer;
          term_vnu_start <= 1'b1;
          term_vnu_offset <= retry_offset;
        end

        default: state <= IDLE;
      endcase
    end
  end

endmodule
