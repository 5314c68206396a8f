// Assertions and cover points of brd_vnu
module brd_vnu_checker
  import brd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           mem_vnu_valid,
    input issue_cmd_t                     mem_vnu_cmd,
    input logic                           cnu_vnu_old_valid,
    input c2v_t       [            P-1:0] cnu_vnu_old,
    input logic                           vnu_cnu_valid,
    input issue_cmd_t                     vnu_cnu_cmd,
    input v2c_t       [            P-1:0] vnu_cnu_list,
    input logic                           cnu_vnu_new_valid,
    input issue_cmd_t                     cnu_vnu_new_ctx,
    input logic                           vnu_mem_valid,
    input issue_cmd_t                     vnu_mem_ctx,
    input logic                           vnu_hd_valid,
    input issue_cmd_t                     vnu_hd_ctx,
    input msg_t                           offset_q,
    input logic                           ext_write_valid,
    input ext_word_t  [            P-1:0] ext_write_data,
    input logic       [NUM_EXT_BANKS-1:0] ext_bank_write,
    input logic       [NUM_EXT_BANKS-1:0] ext_bank_read
);

  typedef logic [GF_W+W_M-1:0] sort_key_t;

  // The list functions take the whole list and read only some fields of it
  /* verilator lint_off UNUSEDSIGNAL */

  // Order of the list, with entry 0 standing for (0, hd)
  function automatic sort_key_t entry_key(input v2c_t list, input int slot);
    return {list.entry[slot].value, list.entry[slot].eta ^ list.hd};
  endfunction

  function automatic bit list_sorted(input v2c_t list);
    for (int slot = 0; slot < N_M - 1; slot++) begin
      if (entry_key(list, slot) >= entry_key(list, slot + 1)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit list_distinct(input v2c_t list);
    for (int first = 0; first < N_M; first++) begin
      for (int second = first + 1; second < N_M; second++) begin
        if (list.entry[first].eta == list.entry[second].eta) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit list_in_range(input v2c_t list);
    for (int slot = 0; slot < N_M; slot++) begin
      if (int'(list.entry[slot].value) > MSG_MAX) begin
        return 1'b0;
      end
    end
    return int'(list.fill) <= MSG_MAX;
  endfunction

  function automatic msg_t fill_of(input v2c_t list, input msg_t offset);
    int sum;
    sum = int'(list.entry[N_M-1].value) + int'(offset);
    return (sum > MSG_MAX) ? msg_t'(MSG_MAX) : msg_t'(sum);
  endfunction

  function automatic bit list_has_tie(input v2c_t list);
    for (int slot = 1; slot < N_M - 1; slot++) begin
      if (list.entry[slot].value == list.entry[slot+1].value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // The value multiset is the same in both domains, so T alone tells whether
  // the last kept entry ties with the first entry left out.
  function automatic bit boundary_tie(input app_word_t extrinsic);
    int sorted[Q];
    for (int x = 0; x < Q; x++) begin
      int value;
      value = (int'(extrinsic[x]) > MSG_MAX) ? MSG_MAX : int'(extrinsic[x]);
      sorted[x] = value;
      for (int place = x; place > 0 && sorted[place-1] > sorted[place]; place--) begin
        sorted[place]   = sorted[place-1];
        sorted[place-1] = value;
      end
    end
    return sorted[N_M-1] == sorted[N_M];
  endfunction

  // Properties are disabled on a copy of the reset, because Verilator flags
  // rst_n (SYNCASYNCNET) once it feeds both the unit's flops and disable iff.
  logic in_reset;

  assign in_reset = !rst_n;

  // Valid history
  logic [ LAT_VNU_ISSUE:1] issue_history;
  logic [LAT_VNU_RETIRE:1] retire_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_history  <= '0;
      retire_history <= '0;
    end else begin
      issue_history  <= {issue_history[LAT_VNU_ISSUE-1:1], mem_vnu_valid};
      retire_history <= {retire_history[LAT_VNU_RETIRE-1:1], cnu_vnu_new_valid};
    end
  end

  // Interface timing
  a_old_with_app :
  assert property (@(posedge clk) disable iff (in_reset) cnu_vnu_old_valid == mem_vnu_valid);

  a_old_zero_first_iter :
  assert property (@(posedge clk) disable iff (in_reset)
      mem_vnu_valid && mem_vnu_cmd.first_iter |-> cnu_vnu_old == '0);

  a_issue_latency :
  assert property (@(posedge clk) disable iff (in_reset)
      vnu_cnu_valid == issue_history[LAT_VNU_ISSUE]);

  property p_issue_cmd;
    issue_cmd_t cmd;
    @(posedge clk) disable iff (in_reset) (mem_vnu_valid,
    cmd = mem_vnu_cmd
    ) |-> ##LAT_VNU_ISSUE vnu_cnu_cmd == cmd;
  endproperty

  a_issue_cmd :
  assert property (p_issue_cmd);

  a_new_contiguous :
  assert property (@(posedge clk) disable iff (in_reset)
      cnu_vnu_new_valid && !cnu_vnu_new_ctx.last_col |=>
      cnu_vnu_new_valid && cnu_vnu_new_ctx.column == $past(
      cnu_vnu_new_ctx.column
  ) + 1'b1);

  a_retire_latency :
  assert property (@(posedge clk) disable iff (in_reset)
      vnu_mem_valid == retire_history[LAT_VNU_RETIRE]);

  property p_retire_ctx;
    issue_cmd_t ctx;
    @(posedge clk) disable iff (in_reset) (cnu_vnu_new_valid,
    ctx = cnu_vnu_new_ctx
    ) |-> ##LAT_VNU_RETIRE vnu_mem_ctx == ctx;
  endproperty

  a_retire_ctx :
  assert property (p_retire_ctx);

  a_hd_with_app :
  assert property (@(posedge clk) disable iff (in_reset)
      vnu_hd_valid == vnu_mem_valid && (!vnu_hd_valid || vnu_hd_ctx == vnu_mem_ctx));

  // Extrinsic banks
  for (genvar bank = 0; bank < NUM_EXT_BANKS; bank++) begin : gen_bank
    a_ext_single_port :
    assert property (@(posedge clk) disable iff (in_reset)
        !(ext_bank_write[bank] && ext_bank_read[bank]));
  end

  // V2C lists
  for (genvar lane = 0; lane < P; lane++) begin : gen_lane
    a_list_head :
    assert property (@(posedge clk) disable iff (in_reset)
        vnu_cnu_valid |-> vnu_cnu_list[lane].entry[0] == '0);

    a_list_sorted :
    assert property (@(posedge clk) disable iff (in_reset) vnu_cnu_valid |-> list_sorted(
        vnu_cnu_list[lane]
    ));

    a_list_distinct :
    assert property (@(posedge clk) disable iff (in_reset) vnu_cnu_valid |-> list_distinct(
        vnu_cnu_list[lane]
    ));

    a_list_in_range :
    assert property (@(posedge clk) disable iff (in_reset) vnu_cnu_valid |-> list_in_range(
        vnu_cnu_list[lane]
    ));

    // The fill leaves the last stage one cycle after the offset is read
    a_list_fill :
    assert property (@(posedge clk) disable iff (in_reset)
        vnu_cnu_valid |-> vnu_cnu_list[lane].fill == fill_of(vnu_cnu_list[lane], $past(offset_q)));

    c_boundary_tie :
    cover property (@(posedge clk) disable iff (in_reset) ext_write_valid && boundary_tie(
        ext_write_data[lane].t
    ));

    c_list_tie :
    cover property (@(posedge clk) disable iff (in_reset) vnu_cnu_valid && list_has_tie(
        vnu_cnu_list[lane]
    ));

    c_fill_saturated :
    cover property (@(posedge clk) disable iff (in_reset)
        vnu_cnu_valid && vnu_cnu_list[lane].fill == msg_t'(MSG_MAX) &&
        int'(vnu_cnu_list[lane].entry[N_M-1].value) + int'($past(
        offset_q
    )) > MSG_MAX);
  end

  // Cover points
  // A tie at the truncation boundary where keeping the lower field element
  // keeps the higher deviation, the case of design-review row R6
  function automatic bit boundary_tie_against_deviation(input app_word_t extrinsic);
    int value[Q];
    int rank[Q];
    int hd;
    bit found;
    for (int x = 0; x < Q; x++) begin
      value[x] = (int'(extrinsic[x]) > MSG_MAX) ? MSG_MAX : int'(extrinsic[x]);
    end
    hd = 0;
    for (int x = 0; x < Q; x++) begin
      rank[x] = 0;
      for (int other = 0; other < Q; other++) begin
        if (value[other] < value[x] || (value[other] == value[x] && other < x)) rank[x]++;
      end
      if (rank[x] == 0) hd = x;
    end
    found = 1'b0;
    for (int kept = 0; kept < Q; kept++) begin
      for (int dropped = 0; dropped < Q; dropped++) begin
        if (rank[kept] < N_M && rank[dropped] >= N_M && value[kept] == value[dropped] &&
            (kept ^ hd) > (dropped ^ hd)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  for (genvar lane = 0; lane < P; lane++) begin : gen_cover_lane
    c_boundary_field_order :
    cover property (@(posedge clk) disable iff (in_reset)
        ext_write_valid && boundary_tie_against_deviation(ext_write_data[lane].t));
  end

endmodule
