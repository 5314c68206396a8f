// Variable-node unit: V2C lists on the issue side, APP updates on the retire side
//
// Every cycle the issue side turns the P APP words of one command into P
// truncated V2C lists and writes the extrinsic T of each lane into the bank
// of its group. The retire side reads T back in the group's output phase,
// adds the new C2V and returns the new APP words with the old and new hard
// decisions. Both sides are fixed pipelines that never stall.
module brd_vnu
  import brd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               term_vnu_start,
    input  msg_t               term_vnu_offset,
    input  logic               mem_vnu_valid,
    input  issue_cmd_t         mem_vnu_cmd,
    input  app_word_t  [P-1:0] mem_vnu_app,
    input  gf_t        [P-1:0] mem_vnu_ch_hd,
    input  logic               cnu_vnu_old_valid,
    input  c2v_t       [P-1:0] cnu_vnu_old,
    output logic               vnu_cnu_valid,
    output issue_cmd_t         vnu_cnu_cmd,
    output v2c_t       [P-1:0] vnu_cnu_list,
    input  logic               cnu_vnu_new_valid,
    input  issue_cmd_t         cnu_vnu_new_ctx,
    input  c2v_t       [P-1:0] cnu_vnu_new,
    output logic               vnu_mem_valid,
    output issue_cmd_t         vnu_mem_ctx,
    output app_word_t  [P-1:0] vnu_mem_app,
    output logic               vnu_hd_valid,
    output issue_cmd_t         vnu_hd_ctx,
    output gf_t        [P-1:0] vnu_hd_old,
    output gf_t        [P-1:0] vnu_hd_new
);

  localparam int ISSUE_STAGES = 11;
  localparam int RETIRE_STAGES = 5;
  localparam int EXT_WRITE_STAGE = 7;
  localparam int EXT_WIDTH = P * $bits(ext_word_t);

  typedef logic [EXT_WIDTH-1:0] ext_flat_t;
  typedef ext_word_t [P-1:0] ext_lanes_t;

  if (LAT_VNU_ISSUE != ISSUE_STAGES || LAT_VNU_RETIRE != RETIRE_STAGES) begin : gen_bad_latency
    $error("brd_vnu: pipeline has %0d issue and %0d retire stages", ISSUE_STAGES, RETIRE_STAGES);
  end

  // Attempt offset
  // The fill stage reads the register directly. brd_sched drains the datapath
  // before an attempt starts, so no command in flight sees a new offset.
  msg_t offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= msg_t'(DEFAULT_OFFSET);
    end else if (term_vnu_start) begin
      offset_q <= term_vnu_offset;
    end
  end

  // Issue valid and command
  logic [ISSUE_STAGES+1:2] issue_valid_q;
  logic [ISSUE_STAGES:1] issue_valid;
  issue_cmd_t [ISSUE_STAGES+1:2] issue_cmd_q;
  issue_cmd_t [ISSUE_STAGES:1] issue_cmd;

  assign issue_valid = {issue_valid_q[ISSUE_STAGES:2], mem_vnu_valid};
  assign issue_cmd[1] = mem_vnu_cmd;
  assign issue_cmd[ISSUE_STAGES:2] = issue_cmd_q[ISSUE_STAGES:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= issue_valid;
    end
  end

  for (genvar stage = 1; stage <= ISSUE_STAGES; stage++) begin : gen_issue_cmd
    always_ff @(posedge clk) begin
      if (issue_valid[stage]) begin
        issue_cmd_q[stage+1] <= issue_cmd[stage];
      end
    end
  end

  assign vnu_cnu_valid = issue_valid_q[ISSUE_STAGES+1];
  assign vnu_cnu_cmd   = issue_cmd_q[ISSUE_STAGES+1];

  // Retire valid and context
  logic [RETIRE_STAGES+1:2] retire_valid_q;
  logic [RETIRE_STAGES:1] retire_valid;
  issue_cmd_t [RETIRE_STAGES+1:2] retire_ctx_q;
  issue_cmd_t [RETIRE_STAGES:1] retire_ctx;

  assign retire_valid = {retire_valid_q[RETIRE_STAGES:2], cnu_vnu_new_valid};
  assign retire_ctx[1] = cnu_vnu_new_ctx;
  assign retire_ctx[RETIRE_STAGES:2] = retire_ctx_q[RETIRE_STAGES:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= '0;
    end else begin
      retire_valid_q <= retire_valid;
    end
  end

  for (genvar stage = 1; stage <= RETIRE_STAGES; stage++) begin : gen_retire_ctx
    always_ff @(posedge clk) begin
      if (retire_valid[stage]) begin
        retire_ctx_q[stage+1] <= retire_ctx[stage];
      end
    end
  end

  assign vnu_mem_valid = retire_valid_q[RETIRE_STAGES+1];
  assign vnu_mem_ctx   = retire_ctx_q[RETIRE_STAGES+1];
  assign vnu_hd_valid  = retire_valid_q[RETIRE_STAGES+1];
  assign vnu_hd_ctx    = retire_ctx_q[RETIRE_STAGES+1];

  // Edge coefficient factors
  gf_t [P-1:0] issue_lane_factor_s2;
  gf_t issue_group_factor_s2;
  gf_t [P-1:0] retire_lane_factor_s2;
  gf_t retire_group_factor_s2;

  brd_vnu_coef u_issue_coef (
      .clk           (clk),
      .enable        (mem_vnu_valid),
      .layer         (mem_vnu_cmd.layer),
      .column        (mem_vnu_cmd.column),
      .group         (mem_vnu_cmd.group),
      .lane_factor_q (issue_lane_factor_s2),
      .group_factor_q(issue_group_factor_s2)
  );

  brd_vnu_coef u_retire_coef (
      .clk           (clk),
      .enable        (cnu_vnu_new_valid),
      .layer         (cnu_vnu_new_ctx.layer),
      .column        (cnu_vnu_new_ctx.column),
      .group         (cnu_vnu_new_ctx.group),
      .lane_factor_q (retire_lane_factor_s2),
      .group_factor_q(retire_group_factor_s2)
  );

  // Extrinsic buffer
  // Banks are single-port. brd_sched spaces the groups of one bank so that
  // a read and a write never meet on it, and the checker holds it to that.
  logic ext_write_valid;
  ext_bank_t ext_write_bank;
  col_t ext_write_column;
  ext_word_t [P-1:0] ext_write_data;
  logic ext_read_valid;
  ext_bank_t ext_read_bank;
  col_t ext_read_column;
  logic [NUM_EXT_BANKS-1:0] ext_bank_write;
  logic [NUM_EXT_BANKS-1:0] ext_bank_read;
  ext_flat_t [NUM_EXT_BANKS-1:0] ext_bank_data;
  ext_word_t [P-1:0] ext_read_data_s2;

  assign ext_write_valid  = issue_valid[EXT_WRITE_STAGE];
  assign ext_write_bank   = issue_cmd[EXT_WRITE_STAGE].ext_bank;
  assign ext_write_column = issue_cmd[EXT_WRITE_STAGE].column;
  assign ext_read_valid   = cnu_vnu_new_valid;
  assign ext_read_bank    = cnu_vnu_new_ctx.ext_bank;
  assign ext_read_column  = cnu_vnu_new_ctx.column;

  for (genvar bank = 0; bank < NUM_EXT_BANKS; bank++) begin : gen_ext_bank
    assign ext_bank_write[bank] = ext_write_valid && (ext_write_bank == ext_bank_t'(bank));
    assign ext_bank_read[bank]  = ext_read_valid && (ext_read_bank == ext_bank_t'(bank));

    brd_ram_sp #(
        .DEPTH(EXT_DEPTH),
        .WIDTH(EXT_WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (ext_bank_write[bank] || ext_bank_read[bank]),
        .we   (ext_bank_write[bank]),
        .addr (ext_bank_write[bank] ? ext_write_column : ext_read_column),
        .wdata(ext_flat_t'(ext_write_data)),
        .rdata(ext_bank_data[bank])
    );
  end

  always_comb begin
    ext_read_data_s2 = '0;
    for (int bank = 0; bank < NUM_EXT_BANKS; bank++) begin
      if (retire_ctx[2].ext_bank == ext_bank_t'(bank)) begin
        ext_read_data_s2 = ext_lanes_t'(ext_bank_data[bank]);
      end
    end
  end

  // Lanes
  for (genvar lane = 0; lane < P; lane++) begin : gen_lane
    brd_vnu_issue u_issue (
        .clk            (clk),
        .stage_valid    (issue_valid),
        .app            (mem_vnu_app[lane]),
        .channel_hd     (mem_vnu_ch_hd[lane]),
        .old_valid      (cnu_vnu_old_valid),
        .old_c2v        (cnu_vnu_old[lane]),
        .channel_src_s2 (issue_cmd[2].channel_src),
        .lane_factor_s2 (issue_lane_factor_s2[lane]),
        .group_factor_s2(issue_group_factor_s2),
        .offset         (offset_q),
        .ext_word_s7    (ext_write_data[lane]),
        .list_q         (vnu_cnu_list[lane])
    );

    brd_vnu_retire u_retire (
        .clk            (clk),
        .stage_valid    (retire_valid),
        .new_c2v        (cnu_vnu_new[lane]),
        .lane_factor_s2 (retire_lane_factor_s2[lane]),
        .group_factor_s2(retire_group_factor_s2),
        .ext_word_s2    (ext_read_data_s2[lane]),
        .app_q          (vnu_mem_app[lane]),
        .hd_old_q       (vnu_hd_old[lane]),
        .hd_new_q       (vnu_hd_new[lane])
    );
  end

endmodule
