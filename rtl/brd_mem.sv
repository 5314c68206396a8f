// APP and row-state memories of the decoder, with the rotation between the
// lane banks and the lanes. Every command reads one word from each lane bank
// (or P channel symbols in the first layer of an attempt) and delivers them
// rotated onto the lanes LAT_ISSUE_DATA cycles later, and every retire is
// rotated back and written to the words that its read used. The row state of
// each group is read for the check node at first_col and written back from a
// one-entry buffer in the next cycle without a read.
module brd_mem
  import brd_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     sched_cmd_valid,
    input  issue_cmd_t                               sched_cmd,
    output logic                                     mem_in_rd_valid,
    output buf_t                                     mem_in_rd_buffer,
    output logic       [CH_BANKS-1:0]                mem_in_rd_bank_en,
    output logic       [CH_BANKS-1:0][CH_ADDR_W-1:0] mem_in_rd_addr,
    input  ch_sym_t    [CH_BANKS-1:0]                in_mem_rd_data,
    output logic                                     mem_vnu_valid,
    output issue_cmd_t                               mem_vnu_cmd,
    output app_word_t  [       P-1:0]                mem_vnu_app,
    output gf_t        [       P-1:0]                mem_vnu_ch_hd,
    output logic                                     mem_cnu_state_valid,
    output row_state_t [       P-1:0]                mem_cnu_state,
    input  logic                                     cnu_mem_state_valid,
    input  layer_t                                   cnu_mem_state_layer,
    input  group_t                                   cnu_mem_state_group,
    input  row_state_t [       P-1:0]                cnu_mem_state,
    input  logic                                     vnu_mem_valid,
    // The retire uses the position and sequence number of the context only
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_cmd_t                               vnu_mem_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  app_word_t  [       P-1:0]                vnu_mem_app,
    output logic                                     mem_sched_retire_valid,
    output seq_t                                     mem_sched_retire_seq,
    output layer_t                                   mem_sched_retire_layer,
    output group_t                                   mem_sched_retire_group,
    output col_t                                     mem_sched_retire_column
);

  localparam int SUB_BANKS = 2;
  localparam int APP_W = $bits(app_word_t);
  localparam int CH_SEL_W = $clog2(CH_BANKS) - LANE_W;
  localparam int CH_UNIT_W = CH_ADDR_W + CH_SEL_W;
  localparam int ROTATE_LO_W = LANE_W / 2;
  localparam int ROTATE_HI_W = LANE_W - ROTATE_LO_W;
  localparam int INDEX_W = LAYER_W + COL_W;
  localparam int ENTRIES = 2 ** INDEX_W;

  if (P < 2 || P > CH_BANKS || (P & (P - 1)) != 0) begin : gen_bad_lanes
    $error("brd_mem: P must be a power of two from 2 to %0d", CH_BANKS);
  end

  // The stages below are built for these latencies
  if (LAT_CMD_TO_RAM != 1 || LAT_ISSUE_DATA != 6 || LAT_MEM_WRITE != 2) begin : gen_bad_latency
    $error("brd_mem: pipeline built for latencies 1, 6 and 2");
  end

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [C2V_ADDR_W-1:0] state_addr_t;
  typedef logic [APP_ADDR_W-1:0] app_addr_t;
  typedef lane_t [ENTRIES-1:0] rotate_table_t;

  // Rotation amount s mod P of each layer and column
  function automatic rotate_table_t make_rotate_table();
    rotate_table_t table_value;
    for (int index = 0; index < ENTRIES; index++) begin
      table_value[index] = '0;
      if ((index >> COL_W) < NB_ROWS && (index % (2 ** COL_W)) < NB_COLS) begin
        table_value[index] =
            lane_t'(int'(code_shift(layer_t'(index >> COL_W), col_t'(index % (2 ** COL_W)))) % P);
      end
    end
    return table_value;
  endfunction

  localparam rotate_table_t ROTATE_TABLE = make_rotate_table();

  function automatic state_addr_t row_state_word(input layer_t layer, input group_t group);
    return state_addr_t'(layer) * state_addr_t'(GROUPS) + state_addr_t'(group);
  endfunction

  // Channel symbol in APP form, A(x) = R(x xor z) with R(0) = 0
  function automatic app_word_t channel_to_app(input ch_sym_t symbol);
    app_word_t word;
    msg_t [Q-1:0] reliability;
    reliability = {symbol.rel, msg_t'(0)};
    for (int element = 0; element < Q; element++) begin
      word[element] = app_t'(reliability[gf_t'(element)^symbol.hd]);
    end
    return word;
  endfunction

  // Issue stage signals
  app_addr_t [P-1:0] issue_app_addr_s0;
  logic [P-1:0][CH_UNIT_W-1:0] issue_ch_unit_s0;
  lane_t issue_rotate_s0;
  logic issue_ch_read_s0;
  logic [CH_BANKS-1:0] issue_ch_bank_en_s0;
  logic [CH_BANKS-1:0][CH_ADDR_W-1:0] issue_ch_addr_s0;

  logic issue_valid_s1;
  issue_cmd_t issue_cmd_s1;
  app_addr_t [P-1:0] issue_app_addr_s1;
  lane_t issue_rotate_s1;

  logic issue_valid_s2;
  issue_cmd_t issue_cmd_s2;
  lane_t issue_rotate_s2;
  app_word_t [P-1:0] issue_bank_app_s2;
  ch_sym_t [P-1:0] issue_bank_ch_s2;

  logic issue_valid_s3;
  issue_cmd_t issue_cmd_s3;
  lane_t issue_rotate_s3;
  app_word_t [P-1:0] issue_bank_app_s3;
  ch_sym_t [P-1:0] issue_bank_ch_s3;

  logic issue_valid_s4;
  issue_cmd_t issue_cmd_s4;
  lane_t issue_rotate_s4;
  app_word_t [P-1:0] issue_bank_app_s4;
  gf_t [P-1:0] issue_bank_hd_s4;
  app_word_t [P-1:0] issue_part_app_s4;
  gf_t [P-1:0] issue_part_hd_s4;

  logic issue_valid_s5;
  issue_cmd_t issue_cmd_s5;
  app_word_t [P-1:0] issue_part_app_s5;
  gf_t [P-1:0] issue_part_hd_s5;
  app_word_t [P-1:0] issue_lane_app_s5;
  gf_t [P-1:0] issue_lane_hd_s5;

  // Retire stage signals
  app_addr_t [P-1:0] retire_app_addr_r0;
  lane_t retire_rotate_r0;
  app_word_t [P-1:0] retire_part_app_r0;

  logic retire_valid_r1;
  seq_t retire_seq_r1;
  layer_t retire_layer_r1;
  group_t retire_group_r1;
  col_t retire_column_r1;
  app_addr_t [P-1:0] retire_app_addr_r1;
  app_word_t [P-1:0] retire_part_app_r1;
  app_word_t [P-1:0] retire_bank_app_r1;

  logic retire_valid_r2;
  seq_t retire_seq_r2;
  layer_t retire_layer_r2;
  group_t retire_group_r2;
  col_t retire_column_r2;
  app_addr_t [P-1:0] retire_app_addr_r2;
  app_word_t [P-1:0] retire_bank_app_r2;

  // APP RAM pins
  logic [SUB_BANKS-1:0] app_sub_rd;
  logic [SUB_BANKS-1:0] app_sub_wr;
  logic [P-1:0][SUB_BANKS-1:0] app_ram_ce;
  logic [P-1:0][SUB_BANKS-1:0] app_ram_we;
  app_addr_t [P-1:0][SUB_BANKS-1:0] app_ram_addr;
  app_word_t [P-1:0] app_ram_wdata;
  app_word_t [P-1:0][SUB_BANKS-1:0] app_ram_rdata;

  // Row state signals
  logic state_rd_en_s0;
  logic state_rd_en_s1;
  state_addr_t state_rd_addr_s1;
  logic state_wr_pending;
  state_addr_t state_wr_addr;
  row_state_t [P-1:0] state_wr_data;
  logic state_wr_go;
  logic state_ram_ce;
  state_addr_t state_ram_addr;

  // Issue addresses
  brd_mem_addr #(
      .COLUMN_SHIFT(1),
      .ADDR_W      (APP_ADDR_W)
  ) u_issue_app_addr (
      .layer    (sched_cmd.layer),
      .group    (sched_cmd.group),
      .column   (sched_cmd.column),
      .bank_addr(issue_app_addr_s0)
  );

  brd_mem_addr #(
      .COLUMN_SHIFT(0),
      .ADDR_W      (CH_UNIT_W)
  ) u_issue_ch_addr (
      .layer    (sched_cmd.layer),
      .group    (sched_cmd.group),
      .column   (sched_cmd.column),
      .bank_addr(issue_ch_unit_s0)
  );

  assign issue_rotate_s0  = ROTATE_TABLE[{sched_cmd.layer, sched_cmd.column}];
  assign issue_ch_read_s0 = sched_cmd_valid && sched_cmd.channel_src;

  // Channel bank map
  // Symbol n = P*unit + b of lane bank b sits in channel bank n mod 16, so a
  // channel bank only ever serves the lane bank of its low LANE_W bits.
  if (CH_SEL_W > 0) begin : gen_ch_map
    logic [P-1:0][CH_SEL_W-1:0] issue_ch_sel_s1;
    logic [P-1:0][CH_SEL_W-1:0] issue_ch_sel_s2;

    always_comb begin
      for (int bank = 0; bank < CH_BANKS; bank++) begin
        issue_ch_bank_en_s0[bank] = issue_ch_read_s0 &&
            issue_ch_unit_s0[bank&(P-1)][CH_SEL_W-1:0] == CH_SEL_W'(bank >> LANE_W);
        issue_ch_addr_s0[bank] = issue_ch_unit_s0[bank&(P-1)][CH_UNIT_W-1:CH_SEL_W];
      end
    end

    always_ff @(posedge clk) begin
      if (issue_ch_read_s0) begin
        for (int bank = 0; bank < P; bank++) begin
          issue_ch_sel_s1[bank] <= issue_ch_unit_s0[bank][CH_SEL_W-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue_valid_s1 && issue_cmd_s1.channel_src) begin
        issue_ch_sel_s2 <= issue_ch_sel_s1;
      end
    end

    always_comb begin
      for (int bank = 0; bank < P; bank++) begin
        issue_bank_ch_s2[bank] = in_mem_rd_data[{issue_ch_sel_s2[bank], LANE_W'(bank)}];
      end
    end

  end else begin : gen_ch_direct

    always_comb begin
      for (int bank = 0; bank < CH_BANKS; bank++) begin
        issue_ch_bank_en_s0[bank] = issue_ch_read_s0;
        issue_ch_addr_s0[bank] = issue_ch_unit_s0[bank];
      end
    end

    assign issue_bank_ch_s2 = in_mem_rd_data;

  end

  // Issue valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      issue_valid_s2 <= 1'b0;
      issue_valid_s3 <= 1'b0;
      issue_valid_s4 <= 1'b0;
      issue_valid_s5 <= 1'b0;
      mem_vnu_valid <= 1'b0;
      mem_in_rd_valid <= 1'b0;
      mem_in_rd_bank_en <= '0;
    end else begin
      issue_valid_s1 <= sched_cmd_valid;
      issue_valid_s2 <= issue_valid_s1;
      issue_valid_s3 <= issue_valid_s2;
      issue_valid_s4 <= issue_valid_s3;
      issue_valid_s5 <= issue_valid_s4;
      mem_vnu_valid <= issue_valid_s5;
      mem_in_rd_valid <= issue_ch_read_s0;
      mem_in_rd_bank_en <= issue_ch_bank_en_s0;
    end
  end

  // Command and read addresses
  always_ff @(posedge clk) begin
    if (sched_cmd_valid) begin
      issue_cmd_s1 <= sched_cmd;
      issue_app_addr_s1 <= issue_app_addr_s0;
      issue_rotate_s1 <= issue_rotate_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_ch_read_s0) begin
      mem_in_rd_buffer <= sched_cmd.buffer;
      mem_in_rd_addr   <= issue_ch_addr_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s1) begin
      issue_cmd_s2 <= issue_cmd_s1;
      issue_rotate_s2 <= issue_rotate_s1;
    end
  end

  // RAM outputs
  // Only a sub-bank select stands between the macro outputs and the flops,
  // because the read access leaves little of the cycle.
  always_comb begin
    for (int bank = 0; bank < P; bank++) begin
      issue_bank_app_s2[bank] = app_ram_rdata[bank][issue_cmd_s2.column[0]];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s2) begin
      issue_cmd_s3 <= issue_cmd_s2;
      issue_rotate_s3 <= issue_rotate_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s2 && !issue_cmd_s2.channel_src) begin
      issue_bank_app_s3 <= issue_bank_app_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s2 && issue_cmd_s2.channel_src) begin
      issue_bank_ch_s3 <= issue_bank_ch_s2;
    end
  end

  // Source select
  always_ff @(posedge clk) begin
    if (issue_valid_s3) begin
      issue_cmd_s4 <= issue_cmd_s3;
      issue_rotate_s4 <= issue_rotate_s3;
      for (int bank = 0; bank < P; bank++) begin
        if (issue_cmd_s3.channel_src) begin
          issue_bank_app_s4[bank] <= channel_to_app(issue_bank_ch_s3[bank]);
          issue_bank_hd_s4[bank]  <= issue_bank_ch_s3[bank].hd;
        end else begin
          issue_bank_app_s4[bank] <= issue_bank_app_s3[bank];
          issue_bank_hd_s4[bank]  <= '0;
        end
      end
    end
  end

  // Rotation onto the lanes
  brd_mem_rotate #(
      .WIDTH    (APP_W),
      .SHIFT_LSB(ROTATE_LO_W),
      .SHIFT_W  (ROTATE_HI_W),
      .DOWN     (1'b0)
  ) u_issue_rotate_app_hi (
      .shift   (issue_rotate_s4[LANE_W-1:ROTATE_LO_W]),
      .data_in (issue_bank_app_s4),
      .data_out(issue_part_app_s4)
  );

  brd_mem_rotate #(
      .WIDTH    (GF_W),
      .SHIFT_LSB(ROTATE_LO_W),
      .SHIFT_W  (ROTATE_HI_W),
      .DOWN     (1'b0)
  ) u_issue_rotate_hd_hi (
      .shift   (issue_rotate_s4[LANE_W-1:ROTATE_LO_W]),
      .data_in (issue_bank_hd_s4),
      .data_out(issue_part_hd_s4)
  );

  always_ff @(posedge clk) begin
    if (issue_valid_s4) begin
      issue_cmd_s5 <= issue_cmd_s4;
      issue_part_app_s5 <= issue_part_app_s4;
      issue_part_hd_s5 <= issue_part_hd_s4;
    end
  end

  if (ROTATE_LO_W > 0) begin : gen_issue_rotate_lo
    logic [ROTATE_LO_W-1:0] issue_rotate_lo_s5;

    always_ff @(posedge clk) begin
      if (issue_valid_s4) begin
        issue_rotate_lo_s5 <= issue_rotate_s4[ROTATE_LO_W-1:0];
      end
    end

    brd_mem_rotate #(
        .WIDTH    (APP_W),
        .SHIFT_LSB(0),
        .SHIFT_W  (ROTATE_LO_W),
        .DOWN     (1'b0)
    ) u_issue_rotate_app_lo (
        .shift   (issue_rotate_lo_s5),
        .data_in (issue_part_app_s5),
        .data_out(issue_lane_app_s5)
    );

    brd_mem_rotate #(
        .WIDTH    (GF_W),
        .SHIFT_LSB(0),
        .SHIFT_W  (ROTATE_LO_W),
        .DOWN     (1'b0)
    ) u_issue_rotate_hd_lo (
        .shift   (issue_rotate_lo_s5),
        .data_in (issue_part_hd_s5),
        .data_out(issue_lane_hd_s5)
    );

  end else begin : gen_issue_rotate_single
    assign issue_lane_app_s5 = issue_part_app_s5;
    assign issue_lane_hd_s5  = issue_part_hd_s5;
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s5) begin
      mem_vnu_cmd   <= issue_cmd_s5;
      mem_vnu_app   <= issue_lane_app_s5;
      mem_vnu_ch_hd <= issue_lane_hd_s5;
    end
  end

  // Retire addresses
  brd_mem_addr #(
      .COLUMN_SHIFT(1),
      .ADDR_W      (APP_ADDR_W)
  ) u_retire_app_addr (
      .layer    (vnu_mem_ctx.layer),
      .group    (vnu_mem_ctx.group),
      .column   (vnu_mem_ctx.column),
      .bank_addr(retire_app_addr_r0)
  );

  assign retire_rotate_r0 = ROTATE_TABLE[{vnu_mem_ctx.layer, vnu_mem_ctx.column}];

  // Rotation back onto the banks
  brd_mem_rotate #(
      .WIDTH    (APP_W),
      .SHIFT_LSB(ROTATE_LO_W),
      .SHIFT_W  (ROTATE_HI_W),
      .DOWN     (1'b1)
  ) u_retire_rotate_hi (
      .shift   (retire_rotate_r0[LANE_W-1:ROTATE_LO_W]),
      .data_in (vnu_mem_app),
      .data_out(retire_part_app_r0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_r1 <= 1'b0;
      retire_valid_r2 <= 1'b0;
      mem_sched_retire_valid <= 1'b0;
    end else begin
      retire_valid_r1 <= vnu_mem_valid;
      retire_valid_r2 <= retire_valid_r1;
      mem_sched_retire_valid <= retire_valid_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (vnu_mem_valid) begin
      retire_seq_r1 <= vnu_mem_ctx.seq;
      retire_layer_r1 <= vnu_mem_ctx.layer;
      retire_group_r1 <= vnu_mem_ctx.group;
      retire_column_r1 <= vnu_mem_ctx.column;
      retire_app_addr_r1 <= retire_app_addr_r0;
      retire_part_app_r1 <= retire_part_app_r0;
    end
  end

  if (ROTATE_LO_W > 0) begin : gen_retire_rotate_lo
    logic [ROTATE_LO_W-1:0] retire_rotate_lo_r1;

    always_ff @(posedge clk) begin
      if (vnu_mem_valid) begin
        retire_rotate_lo_r1 <= retire_rotate_r0[ROTATE_LO_W-1:0];
      end
    end

    brd_mem_rotate #(
        .WIDTH    (APP_W),
        .SHIFT_LSB(0),
        .SHIFT_W  (ROTATE_LO_W),
        .DOWN     (1'b1)
    ) u_retire_rotate_lo (
        .shift   (retire_rotate_lo_r1),
        .data_in (retire_part_app_r1),
        .data_out(retire_bank_app_r1)
    );

  end else begin : gen_retire_rotate_single
    assign retire_bank_app_r1 = retire_part_app_r1;
  end

  always_ff @(posedge clk) begin
    if (retire_valid_r1) begin
      retire_seq_r2 <= retire_seq_r1;
      retire_layer_r2 <= retire_layer_r1;
      retire_group_r2 <= retire_group_r1;
      retire_column_r2 <= retire_column_r1;
      retire_app_addr_r2 <= retire_app_addr_r1;
      retire_bank_app_r2 <= retire_bank_app_r1;
    end
  end

  // Retire pointer
  always_ff @(posedge clk) begin
    if (retire_valid_r2) begin
      mem_sched_retire_seq <= retire_seq_r2;
      mem_sched_retire_layer <= retire_layer_r2;
      mem_sched_retire_group <= retire_group_r2;
      mem_sched_retire_column <= retire_column_r2;
    end
  end

  // APP sub-banks
  // brd_sched keeps a read and a write off one sub-bank in one cycle. Should
  // they meet anyway, the write wins so that no retire is lost.
  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      app_sub_rd[sub] = issue_valid_s1 && !issue_cmd_s1.channel_src &&
          issue_cmd_s1.column[0] == 1'(sub);
      app_sub_wr[sub] = retire_valid_r2 && retire_column_r2[0] == 1'(sub);
    end
  end

  always_comb begin
    for (int bank = 0; bank < P; bank++) begin
      app_ram_wdata[bank] = retire_bank_app_r2[bank];
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        app_ram_ce[bank][sub] = app_sub_rd[sub] || app_sub_wr[sub];
        app_ram_we[bank][sub] = app_sub_wr[sub];
        app_ram_addr[bank][sub] = app_sub_wr[sub] ? retire_app_addr_r2[bank]
                                                  : issue_app_addr_s1[bank];
      end
    end
  end

  for (genvar bank = 0; bank < P; bank++) begin : gen_app_bank
    for (genvar sub = 0; sub < SUB_BANKS; sub++) begin : gen_sub
      brd_ram_sp #(
          .DEPTH(APP_SUB_DEPTH),
          .WIDTH(APP_W)
      ) u_app_ram (
          .clk  (clk),
          .ce   (app_ram_ce[bank][sub]),
          .we   (app_ram_we[bank][sub]),
          .addr (app_ram_addr[bank][sub]),
          .wdata(app_ram_wdata[bank]),
          .rdata(app_ram_rdata[bank][sub])
      );
    end
  end

  // Row state read
  assign state_rd_en_s0 = sched_cmd_valid && sched_cmd.first_col && !sched_cmd.first_iter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_rd_en_s1 <= 1'b0;
      mem_cnu_state_valid <= 1'b0;
    end else begin
      state_rd_en_s1 <= state_rd_en_s0;
      mem_cnu_state_valid <= state_rd_en_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_rd_en_s0) begin
      state_rd_addr_s1 <= row_state_word(sched_cmd.layer, sched_cmd.group);
    end
  end

  // Row state write buffer
  // A write that arrives in the cycle its predecessor drains replaces it in
  // the buffer, which is why the drain does not clear a new arrival.
  assign state_wr_go = state_wr_pending && !state_rd_en_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_wr_pending <= 1'b0;
    end else if (cnu_mem_state_valid) begin
      state_wr_pending <= 1'b1;
    end else if (state_wr_go) begin
      state_wr_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cnu_mem_state_valid) begin
      state_wr_addr <= row_state_word(cnu_mem_state_layer, cnu_mem_state_group);
      state_wr_data <= cnu_mem_state;
    end
  end

  assign state_ram_ce   = state_rd_en_s1 || state_wr_go;
  assign state_ram_addr = state_rd_en_s1 ? state_rd_addr_s1 : state_wr_addr;

  for (genvar lane = 0; lane < P; lane++) begin : gen_state_lane
    brd_ram_sp #(
        .DEPTH(C2V_DEPTH),
        .WIDTH(ROW_STATE_W)
    ) u_state_ram (
        .clk  (clk),
        .ce   (state_ram_ce),
        .we   (state_wr_go),
        .addr (state_ram_addr),
        .wdata(state_wr_data[lane]),
        .rdata(mem_cnu_state[lane])
    );
  end

endmodule
