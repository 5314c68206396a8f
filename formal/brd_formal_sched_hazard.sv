// Layer hazard proof of brd_sched against a contract-timed retire side
module brd_formal_sched_hazard
  import brd_pkg::*;
(
    input logic clk,
    input logic term_sched_start,
    input buf_t term_sched_buffer,
    input logic term_sched_continue,
    input logic term_sched_stop,
    input logic out_sched_staging_free
);

  // Reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic sched_term_iter_done;
  logic sched_cmd_valid;
  issue_cmd_t sched_cmd;
  logic pointer_valid;
  issue_cmd_t pointer_ctx;

  brd_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .term_sched_start       (term_sched_start),
      .term_sched_buffer      (term_sched_buffer),
      .term_sched_continue    (term_sched_continue),
      .term_sched_stop        (term_sched_stop),
      .sched_term_iter_done   (sched_term_iter_done),
      .mem_sched_retire_valid (pointer_valid),
      .mem_sched_retire_seq   (pointer_ctx.seq),
      .mem_sched_retire_layer (pointer_ctx.layer),
      .mem_sched_retire_group (pointer_ctx.group),
      .mem_sched_retire_column(pointer_ctx.column),
      .out_sched_staging_free (out_sched_staging_free),
      .sched_cmd_valid        (sched_cmd_valid),
      .sched_cmd              (sched_cmd)
  );

  // Retire side
  logic retire_valid;
  issue_cmd_t retire_ctx;
  logic write_valid;
  issue_cmd_t write_ctx;
  logic phase_overlap;

  brd_formal_retire_model u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_cmd_valid(sched_cmd_valid),
      .sched_cmd      (sched_cmd),
      .retire_valid   (retire_valid),
      .retire_ctx     (retire_ctx),
      .write_valid    (write_valid),
      .write_ctx      (write_ctx),
      .pointer_valid  (pointer_valid),
      .pointer_ctx    (pointer_ctx),
      .phase_overlap  (phase_overlap)
  );

  // Termination handshake
  logic running;
  logic deciding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      deciding <= 1'b0;
    end else begin
      if (term_sched_start) running <= 1'b1;
      if (term_sched_stop) running <= 1'b0;
      if (sched_term_iter_done) deciding <= 1'b1;
      if (term_sched_continue || term_sched_stop) deciding <= 1'b0;
    end
  end

  m_start_idle :
  assume property (@(posedge clk) !term_sched_start || (rst_n && !running));

  m_buffer_range :
  assume property (@(posedge clk) int'(term_sched_buffer) < NUM_CH_BUF);

  m_decision :
  assume property (@(posedge clk)
      !(term_sched_continue || term_sched_stop) ||
      (rst_n && deciding && !(term_sched_continue && term_sched_stop)));

  // Symbol of lane k in window (layer, group, column)
  function automatic row_t window_symbol(input layer_t layer, input group_t group,
                                         input col_t column, input int lane);
    logic [ROW_W:0] position;
    position = (ROW_W + 1)'(P * int'(group) + lane) + (ROW_W + 1)'(code_shift(layer, column));
    if (position >= (ROW_W + 1)'(Z)) position = position - (ROW_W + 1)'(Z);
    return row_t'(position);
  endfunction

  // Watched symbol, an arbitrary constant, so the proof holds for every one
  col_t watch_column;
  row_t watch_symbol;

  always_ff @(posedge clk) begin
    watch_column <= watch_column;
    watch_symbol <= watch_symbol;
  end

  m_watch_in_code :
  assume property (@(posedge clk) int'(watch_symbol) < Z);

  function automatic logic window_has_watch(input issue_cmd_t cmd);
    logic found;
    found = 1'b0;
    for (int lane = 0; lane < P; lane++) begin
      if (cmd.column == watch_column && window_symbol(
              cmd.layer, cmd.group, cmd.column, lane
          ) == watch_symbol) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Sequence number of the last write of the watched symbol
  seq_t last_seq;
  logic last_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known <= 1'b0;
    end else if (write_valid && window_has_watch(write_ctx)) begin
      last_known <= 1'b1;
    end
    if (write_valid && window_has_watch(write_ctx)) begin
      last_seq <= write_ctx.seq;
    end
  end

  // Command in the cycle its APP read reaches the RAM
  logic [LAT_CMD_TO_RAM:1] read_valid;
  issue_cmd_t [LAT_CMD_TO_RAM:1] read_cmd;
  issue_cmd_t read_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= (LAT_CMD_TO_RAM)'({read_valid, sched_cmd_valid});
    end
    read_cmd <= (LAT_CMD_TO_RAM * $bits(issue_cmd_t))'({read_cmd, sched_cmd});
  end

  assign read_now = read_cmd[LAT_CMD_TO_RAM];

  // A read sees every write of an earlier cycle, so the symbol must already
  // carry the sequence number of the layer before
  logic read_fresh;

  assign read_fresh = !read_valid[LAT_CMD_TO_RAM] || read_now.channel_src || !window_has_watch(
      read_now
  ) || (last_known && last_seq == read_now.seq - seq_t'(1));

  a_read_after_retire :
  assert property (@(posedge clk) !rst_n || read_fresh);

  // The model itself: output phases never meet
  a_model_phases :
  assert property (@(posedge clk) !rst_n || !phase_overlap);

  // Iteration bound: cycles from a start or continue pulse to the done pulse,
  // not counting cycles in which the staging is busy
  localparam int ITERATION_BOUND = 120;
  localparam int AGE_W = 8;

  logic iteration_open;
  logic [AGE_W-1:0] iteration_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iteration_open <= 1'b0;
      iteration_age  <= '0;
    end else if (term_sched_start || term_sched_continue) begin
      iteration_open <= 1'b1;
      iteration_age  <= '0;
    end else if (sched_term_iter_done) begin
      iteration_open <= 1'b0;
    end else if (iteration_open && out_sched_staging_free && iteration_age != '1) begin
      iteration_age <= iteration_age + AGE_W'(1);
    end
  end

  a_iteration_bound :
  assert property (@(posedge clk) !(rst_n && iteration_open) || int'(iteration_age) <= ITERATION_BOUND);

  // Reachability: the first checked read, in layer 1
  c_checked_read :
  cover property (@(posedge clk)
      rst_n && read_valid[LAT_CMD_TO_RAM] && !read_now.channel_src && window_has_watch(
      read_now
  ));

endmodule
