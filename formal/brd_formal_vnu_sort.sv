// Proofs of the partial sort of brd_vnu with free messages
module brd_formal_vnu_sort
  import brd_pkg::*;
(
    input logic         clk,
    input logic         compare_valid,
    input msg_t [Q-1:0] value
);

  localparam int DELAY = 3;
  localparam int KEY_W = W_M + GF_W;

  typedef logic [KEY_W-1:0] key_t;

  // Stage valids as in the issue pipeline, empty at the start
  logic rank_valid = 1'b0;
  logic select_valid = 1'b0;
  logic list_valid = 1'b0;

  always_ff @(posedge clk) begin
    rank_valid   <= compare_valid;
    select_valid <= rank_valid;
    list_valid   <= select_valid;
  end

  gf_t  [N_M-1:0] slot_element;
  msg_t [N_M-1:1] slot_value;

  brd_vnu_sort u_sort (
      .clk           (clk),
      .compare_valid (compare_valid),
      .rank_valid    (rank_valid),
      .select_valid  (select_valid),
      .value         (value),
      .slot_element_q(slot_element),
      .slot_value_q  (slot_value)
  );

`ifndef BRD_FORMAL_SORT_ORDER

  // Ranks distinct in the cycle they are selected from
  for (genvar first = 0; first < Q; first++) begin : gen_first
    for (genvar second = first + 1; second < Q; second++) begin : gen_second
      a_rank_distinct :
      assert property (@(posedge clk)
          !select_valid ||
          u_sort.rank_s3[first] != u_sort.rank_s3[second]);
    end
  end

`else

  // List order, with BRD_FORMAL_SORT_ORDER defined

  // Message of each list beside the pipeline
  msg_t [DELAY:1][Q-1:0] value_pipe;

  always_ff @(posedge clk) begin
    value_pipe <= {value_pipe[DELAY-1:1], value};
  end

  logic check;
  msg_t [Q-1:0] message;
  logic [Q-1:0] listed;

  assign check   = list_valid;
  assign message = value_pipe[DELAY];

  always_comb begin
    listed = '0;
    for (int slot = 0; slot < N_M; slot++) listed[slot_element[slot]] = 1'b1;
  end

  for (genvar slot = 0; slot < N_M - 1; slot++) begin : gen_order
    key_t key_here;
    key_t key_next;

    assign key_here = {
      (slot == 0) ? message[slot_element[0]] : slot_value[slot], slot_element[slot]
    };
    assign key_next = {slot_value[slot+1], slot_element[slot+1]};

    a_slot_order :
    assert property (@(posedge clk) !check || key_here < key_next);
  end

  for (genvar slot = 1; slot < N_M; slot++) begin : gen_value
    a_slot_value :
    assert property (@(posedge clk) !check || slot_value[slot] == message[slot_element[slot]]);
  end

  for (genvar element = 0; element < Q; element++) begin : gen_left_out
    a_left_out :
    assert property (@(posedge clk)
        !check || listed[element] ||
        key_t'({message[element], gf_t'(element)}) > key_t'({slot_value[N_M-1], slot_element[N_M-1]}));
  end

`endif

endmodule
