// Assertions on brd_sched: APP hazards between layers, command order, bank
// and staging rules, and the iteration handshake with brd_term
//
// The hazard check keeps the layer sequence number of the last retire of
// every symbol, from the retire pointer and the plain formula
// c = (P*g + k + s) mod Z, not from the interlock table of the unit.
module brd_sched_checker
  import brd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       term_sched_start,
    input buf_t       term_sched_buffer,
    input logic       term_sched_continue,
    input logic       term_sched_stop,
    input logic       sched_term_iter_done,
    input logic       mem_sched_retire_valid,
    input seq_t       mem_sched_retire_seq,
    input layer_t     mem_sched_retire_layer,
    input group_t     mem_sched_retire_group,
    input col_t       mem_sched_retire_column,
    input logic       out_sched_staging_free,
    input logic       sched_cmd_valid,
    input issue_cmd_t sched_cmd
);

  localparam int READ_DELAY = LAT_CMD_TO_RAM;
  localparam int CYCLE_W = 32;

  function automatic int window_symbol(input layer_t layer, input group_t group, input col_t column,
                                       input int lane);
    return (P * int'(group) + lane + int'(code_shift(layer, column))) % Z;
  endfunction

  // Last retire of every symbol
  seq_t last_seq  [NB_COLS][Z];
  logic last_known[NB_COLS][Z];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int column = 0; column < NB_COLS; column++) begin
        for (int symbol = 0; symbol < Z; symbol++) begin
          last_known[column][symbol] <= 1'b0;
        end
      end
    end else if (mem_sched_retire_valid) begin
      for (int lane = 0; lane < P; lane++) begin
        int symbol;
        symbol = window_symbol(mem_sched_retire_layer, mem_sched_retire_group,
                               mem_sched_retire_column, lane);
        last_seq[int'(mem_sched_retire_column)][symbol]   <= mem_sched_retire_seq;
        last_known[int'(mem_sched_retire_column)][symbol] <= 1'b1;
      end
    end
  end

  // Commands at the APP read
  logic [READ_DELAY:1] read_valid;
  issue_cmd_t read_cmd[1:READ_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid[1] <= sched_cmd_valid;
      for (int stage = 2; stage <= READ_DELAY; stage++) begin
        read_valid[stage] <= read_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    read_cmd[1] <= sched_cmd;
    for (int stage = 2; stage <= READ_DELAY; stage++) begin
      read_cmd[stage] <= read_cmd[stage-1];
    end
  end

  // A write in the cycle before the read is seen on the pointer now
  logic read_stale;

  always_comb begin
    issue_cmd_t cmd;
    int symbol;
    logic fresh;
    cmd = read_cmd[READ_DELAY];
    read_stale = 1'b0;
    symbol = 0;
    fresh = 1'b1;
    if (read_valid[READ_DELAY] && !cmd.channel_src) begin
      for (int lane = 0; lane < P; lane++) begin
        symbol = window_symbol(cmd.layer, cmd.group, cmd.column, lane);
        fresh = last_known[int'(cmd.column)][symbol] &&
            last_seq[int'(cmd.column)][symbol] == cmd.seq - seq_t'(1);
        if (mem_sched_retire_valid && mem_sched_retire_column == cmd.column) begin
          for (int other = 0; other < P; other++) begin
            if (window_symbol(
                    mem_sched_retire_layer, mem_sched_retire_group, mem_sched_retire_column, other
                ) == symbol) begin
              fresh = mem_sched_retire_seq == cmd.seq - seq_t'(1);
            end
          end
        end
        if (!fresh) read_stale = 1'b1;
      end
    end
  end

  // Layer interlock, design-review row R9
  assert property (@(posedge clk) disable iff (!rst_n) !read_stale)
  else
    $error(
        "APP read of layer %0d group %0d column %0d (seq %0d) before the previous layer's retire",
        read_cmd[READ_DELAY].layer,
        read_cmd[READ_DELAY].group,
        read_cmd[READ_DELAY].column,
        read_cmd[READ_DELAY].seq
    );

  // Sub-bank of the read against the write shown on the pointer a cycle later,
  // design-review row R4
  logic clash_valid;
  logic clash_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clash_valid  <= 1'b0;
      clash_parity <= 1'b0;
    end else begin
      clash_valid  <= read_valid[READ_DELAY] && !read_cmd[READ_DELAY].channel_src;
      clash_parity <= read_cmd[READ_DELAY].column[0];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !(clash_valid && mem_sched_retire_valid && mem_sched_retire_column[0] == clash_parity))
  else $error("APP sub-bank %0d read and written in one cycle", clash_parity);

  // Attempt and iteration handshake
  logic running;
  logic deciding;
  logic first_iter;
  buf_t buffer;
  logic [CYCLE_W-1:0] command_count;
  logic [CYCLE_W-1:0] retire_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      deciding <= 1'b0;
      first_iter <= 1'b0;
      buffer <= '0;
      command_count <= '0;
      retire_count <= '0;
    end else begin
      if (term_sched_start && !running) begin
        running <= 1'b1;
        first_iter <= 1'b1;
        buffer <= term_sched_buffer;
      end
      if (sched_term_iter_done) deciding <= 1'b1;
      if (deciding && term_sched_continue) begin
        deciding   <= 1'b0;
        first_iter <= 1'b0;
      end
      if (deciding && term_sched_stop) begin
        deciding <= 1'b0;
        running  <= 1'b0;
      end
      command_count <= command_count + CYCLE_W'(sched_cmd_valid);
      retire_count  <= retire_count + CYCLE_W'(mem_sched_retire_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) term_sched_start |-> !running)
  else $error("attempt started while one runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      (term_sched_continue || term_sched_stop) |-> deciding && !(term_sched_continue && term_sched_stop))
  else $error("continue or stop outside a decision");

  assert property (@(posedge clk) disable iff (!rst_n) sched_cmd_valid |-> running && !deciding)
  else $error("command outside an iteration");

  assert property (@(posedge clk) disable iff (!rst_n) sched_term_iter_done |-> running && !deciding)
  else $error("iteration done outside an iteration");

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_iter_done |-> command_count == retire_count)
  else $error("iteration done with %0d retires missing", command_count - retire_count);

  // Iteration bound, proved at the formal configuration. Cycles in which the
  // staging is busy are not counted, because the staging wait is bounded by
  // the output side.
  localparam int DRAIN = ROUND_TRIP + LAT_CMD_TO_RAM + 2;
  localparam int ITERATION_BOUND = NB_ROWS * (GROUPS * (NB_COLS + 1) + 1 + DRAIN) - 1;

  logic iteration_open;
  logic [CYCLE_W-1:0] iteration_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_open <= 1'b0;
      iteration_age  <= '0;
    end else if ((term_sched_start && !running) || (deciding && term_sched_continue)) begin
      iteration_open <= 1'b1;
      iteration_age  <= CYCLE_W'(1);
    end else if (sched_term_iter_done) begin
      iteration_open <= 1'b0;
    end else if (iteration_open && out_sched_staging_free) begin
      iteration_age <= iteration_age + CYCLE_W'(1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      iteration_open |-> iteration_age <= CYCLE_W'(ITERATION_BOUND))
  else $error("iteration runs past %0d cycles", ITERATION_BOUND);

  // Command order, flags and sequence number
  layer_t expect_layer;
  group_t expect_group;
  col_t expect_column;
  seq_t expect_seq;
  ext_bank_t expect_bank;
  logic [NUM_EXT_BANKS-1:0][CYCLE_W-1:0] bank_last_cycle;
  logic [NUM_EXT_BANKS-1:0] bank_used;
  logic [CYCLE_W-1:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_layer <= '0;
      expect_group <= '0;
      expect_column <= '0;
      expect_seq <= '0;
      expect_bank <= '0;
      bank_used <= '0;
      bank_last_cycle <= '0;
      cycle <= '0;
    end else begin
      cycle <= cycle + CYCLE_W'(1);
      if (sched_cmd_valid) begin
        if (int'(sched_cmd.column) != NB_COLS - 1) begin
          expect_column <= sched_cmd.column + col_t'(1);
        end else begin
          expect_column <= '0;
          expect_bank <= (int'(expect_bank) == NUM_EXT_BANKS - 1) ? '0 : expect_bank + ext_bank_t'(1);
          bank_last_cycle[sched_cmd.ext_bank] <= cycle;
          bank_used[sched_cmd.ext_bank] <= 1'b1;
          if (int'(sched_cmd.group) != GROUPS - 1) begin
            expect_group <= sched_cmd.group + group_t'(1);
          end else begin
            expect_group <= '0;
            expect_seq <= sched_cmd.seq + seq_t'(1);
            expect_layer <= (int'(sched_cmd.layer) == NB_ROWS - 1) ? '0 : sched_cmd.layer + layer_t'(1);
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_valid |-> sched_cmd.layer == expect_layer && sched_cmd.group == expect_group &&
          sched_cmd.column == expect_column && sched_cmd.seq == expect_seq &&
          sched_cmd.ext_bank == expect_bank)
  else
    $error(
        "command layer %0d group %0d column %0d seq %0d bank %0d out of order",
        sched_cmd.layer,
        sched_cmd.group,
        sched_cmd.column,
        sched_cmd.seq,
        sched_cmd.ext_bank
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_valid |-> sched_cmd.first_iter == first_iter && sched_cmd.buffer == buffer &&
          sched_cmd.channel_src == (first_iter && sched_cmd.layer == '0) &&
          sched_cmd.first_col == (sched_cmd.column == '0) &&
          sched_cmd.last_col == (int'(sched_cmd.column) == NB_COLS - 1))
  else $error("command flags or buffer wrong");

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_valid && sched_cmd.first_col && bank_used[sched_cmd.ext_bank] |->
          cycle - bank_last_cycle[sched_cmd.ext_bank] >= CYCLE_W'(EXT_BANK_HOLD))
  else $error("extrinsic bank %0d reused before its hold time", sched_cmd.ext_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_valid && sched_cmd.first_iter && int'(sched_cmd.layer) == NB_ROWS - 1 &&
          sched_cmd.group == '0 && sched_cmd.first_col |-> $past(
      out_sched_staging_free
  ))
  else $error("last layer of the first iteration started while the staging was busy");

  // Cover points
  // The wait conditions are internal to the unit, so they are read by name
  // through the instance this checker is bound into.
  logic head_waiting;

  assign head_waiting = brd_sched.state == brd_sched.RUN && brd_sched.head_valid_s2;

  c_wait_interlock :
  cover property (@(posedge clk) disable iff (!rst_n) head_waiting && !brd_sched.interlock_ok);

  c_wait_app_bank :
  cover property (@(posedge clk) disable iff (!rst_n) head_waiting && !brd_sched.bank_ok);

  // The extrinsic bank count already spans the hold time, so the hold never
  // stops a command. We cover a bank taken again as early as the rotation
  // allows instead.
  c_ext_bank_earliest :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_valid && sched_cmd.first_col && bank_used[sched_cmd.ext_bank] &&
      cycle - bank_last_cycle[sched_cmd.ext_bank] == CYCLE_W'((NUM_EXT_BANKS - 1) * NB_COLS + 1));

  c_wait_staging :
  cover property (@(posedge clk) disable iff (!rst_n) head_waiting && !brd_sched.staging_ok);

endmodule
