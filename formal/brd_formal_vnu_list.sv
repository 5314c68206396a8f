// V2C list proof of brd_vnu with free inputs
module brd_formal_vnu_list
  import brd_pkg::*;
(
    input logic               clk,
    input logic               term_vnu_start,
    input msg_t               term_vnu_offset,
    input logic               mem_vnu_valid,
    input issue_cmd_t         mem_vnu_cmd,
    input app_word_t  [P-1:0] mem_vnu_app,
    input gf_t        [P-1:0] mem_vnu_ch_hd,
    input logic               cnu_vnu_old_valid,
    input c2v_t       [P-1:0] cnu_vnu_old,
    input logic               cnu_vnu_new_valid,
    input issue_cmd_t         cnu_vnu_new_ctx,
    input c2v_t       [P-1:0] cnu_vnu_new
);

  localparam int DELAY = LAT_VNU_ISSUE;

  // Reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic vnu_cnu_valid;
  issue_cmd_t vnu_cnu_cmd;
  v2c_t [P-1:0] vnu_cnu_list;
  logic vnu_mem_valid;
  issue_cmd_t vnu_mem_ctx;
  app_word_t [P-1:0] vnu_mem_app;
  logic vnu_hd_valid;
  issue_cmd_t vnu_hd_ctx;
  gf_t [P-1:0] vnu_hd_old;
  gf_t [P-1:0] vnu_hd_new;

  brd_vnu u_vnu (
      .clk              (clk),
      .rst_n            (rst_n),
      .term_vnu_start   (term_vnu_start),
      .term_vnu_offset  (term_vnu_offset),
      .mem_vnu_valid    (mem_vnu_valid),
      .mem_vnu_cmd      (mem_vnu_cmd),
      .mem_vnu_app      (mem_vnu_app),
      .mem_vnu_ch_hd    (mem_vnu_ch_hd),
      .cnu_vnu_old_valid(cnu_vnu_old_valid),
      .cnu_vnu_old      (cnu_vnu_old),
      .vnu_cnu_valid    (vnu_cnu_valid),
      .vnu_cnu_cmd      (vnu_cnu_cmd),
      .vnu_cnu_list     (vnu_cnu_list),
      .cnu_vnu_new_valid(cnu_vnu_new_valid),
      .cnu_vnu_new_ctx  (cnu_vnu_new_ctx),
      .cnu_vnu_new      (cnu_vnu_new),
      .vnu_mem_valid    (vnu_mem_valid),
      .vnu_mem_ctx      (vnu_mem_ctx),
      .vnu_mem_app      (vnu_mem_app),
      .vnu_hd_valid     (vnu_hd_valid),
      .vnu_hd_ctx       (vnu_hd_ctx),
      .vnu_hd_old       (vnu_hd_old),
      .vnu_hd_new       (vnu_hd_new)
  );

  // Contract of the inputs
  logic [DELAY:1] issue_history;
  logic offset_known;
  msg_t attempt_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_history <= '0;
      offset_known  <= 1'b0;
    end else begin
      issue_history <= {issue_history[DELAY-1:1], mem_vnu_valid};
      if (term_vnu_start) offset_known <= 1'b1;
    end
    if (term_vnu_start) attempt_offset <= term_vnu_offset;
  end

  m_old_with_app :
  assume property (@(posedge clk) cnu_vnu_old_valid == mem_vnu_valid);

  m_block_in_code :
  assume property (@(posedge clk) !mem_vnu_valid || int'(mem_vnu_cmd.layer) < NB_ROWS);

  m_commands_in_attempt :
  assume property (@(posedge clk) !mem_vnu_valid || (rst_n && offset_known));

  m_offset_when_drained :
  assume property (@(posedge clk) !term_vnu_start || (!mem_vnu_valid && issue_history == '0));

  // Offset beside the pipeline
  msg_t [DELAY:1] offset_pipe;

  always_ff @(posedge clk) begin
    offset_pipe <= {offset_pipe[DELAY-1:1], attempt_offset};
  end

  // List checks of every lane
  logic [P-1:0] head_ok;
  logic [P-1:0] range_ok;
  logic [P-1:0] fill_ok;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      v2c_t list;
      logic [W_M:0] fill_sum;
      list = vnu_cnu_list[lane];
      head_ok[lane] = list.entry[0] == '0;
      range_ok[lane] = int'(list.fill) <= MSG_MAX;
      for (int slot = 0; slot < N_M; slot++) begin
        if (int'(list.entry[slot].value) > MSG_MAX) range_ok[lane] = 1'b0;
      end
      fill_sum = {1'b0, list.entry[N_M-1].value} + {1'b0, offset_pipe[DELAY]};
      fill_ok[lane] = list.fill == (fill_sum[W_M] ? msg_t'(MSG_MAX) : fill_sum[W_M-1:0]);
    end
  end

  a_list_head :
  assert property (@(posedge clk) !(rst_n && vnu_cnu_valid) || &head_ok);

  a_list_in_range :
  assert property (@(posedge clk) !(rst_n && vnu_cnu_valid) || &range_ok);

  a_list_fill :
  assert property (@(posedge clk) !(rst_n && vnu_cnu_valid) || &fill_ok);

  // Reachability
  c_list :
  cover property (@(posedge clk) rst_n && vnu_cnu_valid && vnu_cnu_list[0].fill == msg_t'(MSG_MAX));

  // Induction lemmas: the pipeline valid and the attempt offset
  a_lemma_latency :
  assert property (@(posedge clk) !rst_n || vnu_cnu_valid == issue_history[DELAY]);

  a_lemma_offset :
  assert property (@(posedge clk) !(rst_n && offset_known) || u_vnu.offset_q == attempt_offset);

endmodule
