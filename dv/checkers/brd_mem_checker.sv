// Assertions on brd_mem, with banks and words from the plain circulant formula

// The assertions sample rst_n at the clock while the unit uses it as an
// asynchronous reset, which Verilator reports on the unit's rst_n.
/* verilator lint_off SYNCASYNCNET */
module brd_mem_checker
  import brd_pkg::*;
  import brd_code_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       sched_cmd_valid,
    input issue_cmd_t                                                 sched_cmd,
    input logic                                                       mem_in_rd_valid,
    input buf_t                                                       mem_in_rd_buffer,
    input logic       [  CH_BANKS-1:0]                                mem_in_rd_bank_en,
    input logic       [  CH_BANKS-1:0][CH_ADDR_W-1:0]                 mem_in_rd_addr,
    input ch_sym_t    [  CH_BANKS-1:0]                                in_mem_rd_data,
    input logic                                                       mem_vnu_valid,
    input issue_cmd_t                                                 mem_vnu_cmd,
    input app_word_t  [         P-1:0]                                mem_vnu_app,
    input gf_t        [         P-1:0]                                mem_vnu_ch_hd,
    input logic                                                       mem_cnu_state_valid,
    input logic                                                       cnu_mem_state_valid,
    input layer_t                                                     cnu_mem_state_layer,
    input group_t                                                     cnu_mem_state_group,
    input row_state_t [         P-1:0]                                cnu_mem_state,
    input logic                                                       vnu_mem_valid,
    input issue_cmd_t                                                 vnu_mem_ctx,
    input app_word_t  [         P-1:0]                                vnu_mem_app,
    input logic                                                       mem_sched_retire_valid,
    input seq_t                                                       mem_sched_retire_seq,
    input layer_t                                                     mem_sched_retire_layer,
    input group_t                                                     mem_sched_retire_group,
    input col_t                                                       mem_sched_retire_column,
    // APP RAM pins
    input logic       [         P-1:0][          1:0]                 app_ram_ce,
    input logic       [         P-1:0][          1:0]                 app_ram_we,
    input logic       [         P-1:0][          1:0][APP_ADDR_W-1:0] app_ram_addr,
    input app_word_t  [         P-1:0]                                app_ram_wdata,
    input app_word_t  [         P-1:0][          1:0]                 app_ram_rdata,
    // Row state RAM pins
    input logic                                                       state_ram_ce,
    input logic                                                       state_wr_go,
    input logic       [C2V_ADDR_W-1:0]                                state_ram_addr,
    input row_state_t [         P-1:0]                                state_wr_data,
    input logic                                                       state_wr_pending,
    input logic                                                       state_rd_en_s1
);

  localparam int SUB_BANKS = 2;
  localparam int ISSUE_DEPTH = LAT_ISSUE_DATA;
  localparam int RETIRE_DEPTH = LAT_MEM_WRITE + 1;

  // Plain address formulas
  function automatic int window_symbol(input layer_t layer, input group_t group, input col_t column,
                                       input int lane);
    return (P * int'(group) + lane + CODE_SHIFT[int'(layer)][int'(column)]) % Z;
  endfunction

  function automatic int app_bank(input int symbol);
    return symbol % P;
  endfunction

  function automatic int app_word(input col_t column, input int symbol);
    return (int'(column) / 2) * GROUPS + symbol / P;
  endfunction

  function automatic int channel_symbol(input col_t column, input int symbol);
    return int'(column) * Z + symbol;
  endfunction

  function automatic int lane_app_bank(input layer_t layer, input group_t group, input col_t column,
                                       input int lane);
    return app_bank(window_symbol(layer, group, column, lane));
  endfunction

  function automatic int lane_app_word(input layer_t layer, input group_t group, input col_t column,
                                       input int lane);
    return app_word(column, window_symbol(layer, group, column, lane));
  endfunction

  function automatic int lane_channel_bank(input layer_t layer, input group_t group,
                                           input col_t column, input int lane);
    return channel_symbol(column, window_symbol(layer, group, column, lane)) % CH_BANKS;
  endfunction

  function automatic int lane_channel_word(input layer_t layer, input group_t group,
                                           input col_t column, input int lane);
    return channel_symbol(column, window_symbol(layer, group, column, lane)) / CH_BANKS;
  endfunction

  function automatic app_word_t channel_word(input ch_sym_t symbol);
    app_word_t word;
    for (int element = 0; element < Q; element++) begin
      int eta;
      eta = element ^ int'(symbol.hd);
      word[element] = (eta == 0) ? '0 : app_t'(symbol.rel[eta]);
    end
    return word;
  endfunction

  // Command history
  logic [ISSUE_DEPTH:1] issue_valid;
  issue_cmd_t issue_cmd[1:ISSUE_DEPTH];
  logic [RETIRE_DEPTH:1] retire_valid;
  issue_cmd_t retire_ctx[1:RETIRE_DEPTH];
  app_word_t [P-1:0] retire_app[1:RETIRE_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid  <= '0;
      retire_valid <= '0;
    end else begin
      issue_valid  <= {issue_valid[ISSUE_DEPTH-1:1], sched_cmd_valid};
      retire_valid <= {retire_valid[RETIRE_DEPTH-1:1], vnu_mem_valid};
    end
  end

  always_ff @(posedge clk) begin
    issue_cmd[1]  <= sched_cmd;
    retire_ctx[1] <= vnu_mem_ctx;
    retire_app[1] <= vnu_mem_app;
    for (int stage = 2; stage <= ISSUE_DEPTH; stage++) begin
      issue_cmd[stage] <= issue_cmd[stage-1];
    end
    for (int stage = 2; stage <= RETIRE_DEPTH; stage++) begin
      retire_ctx[stage] <= retire_ctx[stage-1];
      retire_app[stage] <= retire_app[stage-1];
    end
  end

  // Expected lane data, sampled when the RAM or channel data is out
  localparam int DATA_STAGE = LAT_CMD_TO_RAM + 1;

  // Only the position and source fields of these copies are compared
  /* verilator lint_off UNUSEDSIGNAL */
  issue_cmd_t data_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  app_word_t [P-1:0] expected_app_now;
  gf_t [P-1:0] expected_hd_now;
  app_word_t [P-1:0] expected_app[DATA_STAGE+1:ISSUE_DEPTH];
  gf_t [P-1:0] expected_hd[DATA_STAGE+1:ISSUE_DEPTH];

  assign data_cmd = issue_cmd[DATA_STAGE];

  always_comb begin
    expected_app_now = '0;
    expected_hd_now  = '0;
    for (int lane = 0; lane < P; lane++) begin
      if (data_cmd.channel_src) begin
        expected_app_now[lane] =
            channel_word(in_mem_rd_data[
                         lane_channel_bank(data_cmd.layer, data_cmd.group, data_cmd.column, lane)]);
        expected_hd_now[lane] = in_mem_rd_data[
            lane_channel_bank(data_cmd.layer, data_cmd.group, data_cmd.column, lane)].hd;
      end else begin
        expected_app_now[lane] =
            app_ram_rdata[lane_app_bank(data_cmd.layer, data_cmd.group, data_cmd.column, lane)][
            data_cmd.column[0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_app[DATA_STAGE+1] <= expected_app_now;
    expected_hd[DATA_STAGE+1]  <= expected_hd_now;
    for (int stage = DATA_STAGE + 2; stage <= ISSUE_DEPTH; stage++) begin
      expected_app[stage] <= expected_app[stage-1];
      expected_hd[stage]  <= expected_hd[stage-1];
    end
  end

  // APP RAM pins against the read and the write due this cycle
  logic read_due;
  logic write_due;
  /* verilator lint_off UNUSEDSIGNAL */
  issue_cmd_t read_cmd;
  issue_cmd_t write_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic app_pin_error;
  logic app_route_error;

  assign read_due  = issue_valid[LAT_CMD_TO_RAM] && !issue_cmd[LAT_CMD_TO_RAM].channel_src;
  assign read_cmd  = issue_cmd[LAT_CMD_TO_RAM];
  assign write_due = retire_valid[LAT_MEM_WRITE];
  assign write_ctx = retire_ctx[LAT_MEM_WRITE];

  logic [SUB_BANKS-1:0] read_here;
  logic [SUB_BANKS-1:0] write_here;

  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      read_here[sub]  = read_due && read_cmd.column[0] == 1'(sub);
      write_here[sub] = write_due && write_ctx.column[0] == 1'(sub);
    end
  end

  logic [P-1:0] read_bank_hit;
  logic [P-1:0] write_bank_hit;
  int read_word[P];
  int write_word[P];
  int write_lane[P];

  // Expected word of every bank, and the lane that writes it
  always_comb begin
    app_route_error = 1'b0;
    read_bank_hit   = '0;
    write_bank_hit  = '0;
    for (int bank = 0; bank < P; bank++) begin
      read_word[bank]  = -1;
      write_word[bank] = -1;
      write_lane[bank] = 0;
    end
    for (int lane = 0; lane < P; lane++) begin
      if (read_due && read_bank_hit[lane_app_bank(
              read_cmd.layer, read_cmd.group, read_cmd.column, lane
          )]) begin
        app_route_error = 1'b1;
      end
      read_bank_hit[lane_app_bank(read_cmd.layer, read_cmd.group, read_cmd.column, lane)] = 1'b1;
      read_word[lane_app_bank(read_cmd.layer, read_cmd.group, read_cmd.column, lane)] =
          lane_app_word(read_cmd.layer, read_cmd.group, read_cmd.column, lane);
      if (write_due && write_bank_hit[lane_app_bank(
              write_ctx.layer, write_ctx.group, write_ctx.column, lane
          )]) begin
        app_route_error = 1'b1;
      end
      write_bank_hit[lane_app_bank(write_ctx.layer, write_ctx.group, write_ctx.column, lane)] =
          1'b1;
      write_word[lane_app_bank(write_ctx.layer, write_ctx.group, write_ctx.column, lane)] =
          lane_app_word(write_ctx.layer, write_ctx.group, write_ctx.column, lane);
      write_lane[lane_app_bank(write_ctx.layer, write_ctx.group, write_ctx.column, lane)] = lane;
    end
  end

  // Pins of every sub-bank
  always_comb begin
    app_pin_error = 1'b0;
    for (int bank = 0; bank < P; bank++) begin
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        if (app_ram_ce[bank][sub] != (read_here[sub] || write_here[sub])) app_pin_error = 1'b1;
        if (write_here[sub]) begin
          if (!app_ram_we[bank][sub]) app_pin_error = 1'b1;
          if (int'(app_ram_addr[bank][sub]) != write_word[bank]) app_pin_error = 1'b1;
          if (app_ram_wdata[bank] != retire_app[LAT_MEM_WRITE][write_lane[bank]]) begin
            app_pin_error = 1'b1;
          end
        end else if (read_here[sub]) begin
          if (app_ram_we[bank][sub]) app_pin_error = 1'b1;
          if (int'(app_ram_addr[bank][sub]) != read_word[bank]) app_pin_error = 1'b1;
        end
      end
    end
  end

  // Design-review row R4
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_due && write_due && read_cmd.column[0] == write_ctx.column[0]))
  else $error("APP sub-bank %0d read and written in one cycle", read_cmd.column[0]);

  assert property (@(posedge clk) disable iff (!rst_n) !app_route_error)
  else $error("two lanes of one window map to one APP bank");

  assert property (@(posedge clk) disable iff (!rst_n) !app_pin_error)
  else
    $error(
        "APP RAM pins differ from the expected read (layer %0d group %0d column %0d) or write (layer %0d group %0d column %0d)",
        read_cmd.layer,
        read_cmd.group,
        read_cmd.column,
        write_ctx.layer,
        write_ctx.group,
        write_ctx.column
    );

  // Channel read
  logic channel_due;
  logic channel_error;

  assign channel_due = issue_valid[LAT_CMD_TO_RAM] && issue_cmd[LAT_CMD_TO_RAM].channel_src;

  logic [CH_BANKS-1:0] channel_bank_hit;

  always_comb begin
    channel_error = mem_in_rd_valid != channel_due;
    channel_bank_hit = '0;
    if (channel_due) begin
      if (mem_in_rd_buffer != read_cmd.buffer) channel_error = 1'b1;
      for (int lane = 0; lane < P; lane++) begin
        if (channel_bank_hit[lane_channel_bank(
                read_cmd.layer, read_cmd.group, read_cmd.column, lane
            )]) begin
          channel_error = 1'b1;
        end
        channel_bank_hit[lane_channel_bank(read_cmd.layer, read_cmd.group, read_cmd.column, lane)] =
            1'b1;
        if (int'(mem_in_rd_addr[lane_channel_bank(
                read_cmd.layer, read_cmd.group, read_cmd.column, lane
            )]) != lane_channel_word(
                read_cmd.layer, read_cmd.group, read_cmd.column, lane
            )) begin
          channel_error = 1'b1;
        end
      end
    end
    if (mem_in_rd_bank_en != channel_bank_hit) channel_error = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !channel_error)
  else
    $error(
        "channel read differs from layer %0d group %0d column %0d, or targets a bank twice",
        read_cmd.layer,
        read_cmd.group,
        read_cmd.column
    );

  // Lane data and command at brd_vnu
  logic lane_error;

  always_comb begin
    lane_error = 1'b0;
    if (mem_vnu_valid != issue_valid[ISSUE_DEPTH]) lane_error = 1'b1;
    if (issue_valid[ISSUE_DEPTH]) begin
      if (mem_vnu_cmd != issue_cmd[ISSUE_DEPTH]) lane_error = 1'b1;
      if (mem_vnu_app != expected_app[ISSUE_DEPTH]) lane_error = 1'b1;
      if (issue_cmd[ISSUE_DEPTH].channel_src && mem_vnu_ch_hd != expected_hd[ISSUE_DEPTH]) begin
        lane_error = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !lane_error)
  else
    $error(
        "lane data for layer %0d group %0d column %0d did not come from its symbols",
        issue_cmd[ISSUE_DEPTH].layer,
        issue_cmd[ISSUE_DEPTH].group,
        issue_cmd[ISSUE_DEPTH].column
    );

  // Retire pointer
  logic pointer_error;

  always_comb begin
    pointer_error = mem_sched_retire_valid != retire_valid[RETIRE_DEPTH];
    if (retire_valid[RETIRE_DEPTH]) begin
      if (mem_sched_retire_seq != retire_ctx[RETIRE_DEPTH].seq ||
          mem_sched_retire_layer != retire_ctx[RETIRE_DEPTH].layer ||
          mem_sched_retire_group != retire_ctx[RETIRE_DEPTH].group ||
          mem_sched_retire_column != retire_ctx[RETIRE_DEPTH].column) begin
        pointer_error = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !pointer_error)
  else $error("retire pointer does not follow the write");

  // Retire timing. Column j of a group retires LAT_LAST_TO_RETIRE + j cycles
  // after the group's last column was on sched_cmd, one column a cycle and in
  // issue order, with the place and sequence number of that command. The
  // formal proofs of brd_sched model the datapath by exactly this delay line.
  localparam int RETIRE_SPAN = LAT_LAST_TO_RETIRE + NB_COLS - 1;

  logic [RETIRE_SPAN:1] last_valid;
  issue_cmd_t last_cmd[1:RETIRE_SPAN];
  logic [NB_COLS-1:0] retire_due;
  issue_cmd_t retire_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= {last_valid[RETIRE_SPAN-1:1], sched_cmd_valid && sched_cmd.last_col};
    end
  end

  always_ff @(posedge clk) begin
    last_cmd[1] <= sched_cmd;
    for (int stage = 2; stage <= RETIRE_SPAN; stage++) begin
      last_cmd[stage] <= last_cmd[stage-1];
    end
  end

  always_comb begin
    retire_expected = '0;
    for (int column = 0; column < NB_COLS; column++) begin
      retire_due[column] = last_valid[LAT_LAST_TO_RETIRE+column];
      if (retire_due[column]) begin
        retire_expected = last_cmd[LAT_LAST_TO_RETIRE+column];
        retire_expected.column = col_t'(column);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_due))
  else $error("output phases of two groups overlap");

  assert property (@(posedge clk) disable iff (!rst_n)
      vnu_mem_valid == |retire_due &&
      (!vnu_mem_valid || (vnu_mem_ctx.seq == retire_expected.seq &&
                          vnu_mem_ctx.layer == retire_expected.layer &&
                          vnu_mem_ctx.group == retire_expected.group &&
                          vnu_mem_ctx.column == retire_expected.column)))
  else
    $error(
        "retire of layer %0d group %0d column %0d (seq %0d) off the last column's delay line",
        vnu_mem_ctx.layer,
        vnu_mem_ctx.group,
        vnu_mem_ctx.column,
        vnu_mem_ctx.seq
    );

  // Row state read
  logic state_read_due;
  logic state_read_error;

  assign state_read_due = issue_valid[LAT_CMD_TO_RAM] && read_cmd.first_col && !read_cmd.first_iter;

  always_comb begin
    state_read_error = 1'b0;
    if (state_read_due) begin
      if (!state_ram_ce || state_wr_go) state_read_error = 1'b1;
      if (int'(state_ram_addr) != int'(read_cmd.layer) * GROUPS + int'(read_cmd.group)) begin
        state_read_error = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !state_read_error)
  else $error("row state read of layer %0d group %0d missed", read_cmd.layer, read_cmd.group);

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cnu_state_valid == (issue_valid[LAT_CMD_TO_RAM+1] &&
          issue_cmd[LAT_CMD_TO_RAM+1].first_col && !issue_cmd[LAT_CMD_TO_RAM+1].first_iter))
  else $error("mem_cnu_state_valid off its cycle");

  // Row state write
  logic state_expect_pending;
  logic [C2V_ADDR_W-1:0] state_expect_addr;
  row_state_t [P-1:0] state_expect_data;
  logic state_write_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_expect_pending <= 1'b0;
    end else if (cnu_mem_state_valid) begin
      state_expect_pending <= 1'b1;
    end else if (state_wr_go) begin
      state_expect_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cnu_mem_state_valid) begin
      state_expect_addr <= C2V_ADDR_W'(int'(cnu_mem_state_layer) * GROUPS +
                                            int'(cnu_mem_state_group));
      state_expect_data <= cnu_mem_state;
    end
  end

  always_comb begin
    state_write_error = 1'b0;
    if (state_wr_go) begin
      if (!state_expect_pending || !state_ram_ce || state_ram_addr != state_expect_addr ||
          state_wr_data != state_expect_data) begin
        state_write_error = 1'b1;
      end
    end
    if (state_expect_pending && !state_read_due && !state_wr_go) state_write_error = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !state_write_error)
  else $error("row state write not done in the first cycle without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(cnu_mem_state_valid && state_wr_pending && state_rd_en_s1))
  else $error("buffered row state write overwritten before it was done");

  // Cover points
  // The buffer owners are kept by brd_in, so the top level's net is read by
  // name. A channel read then means one buffer loads and one is output.
  c_buffers_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_in_rd_valid && &brd_top.in_out_buffer_busy);

endmodule
/* verilator lint_on SYNCASYNCNET */
