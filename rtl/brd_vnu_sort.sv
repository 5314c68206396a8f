// The N_M smallest entries of a 16-entry message, in order
//
// Entries are ranked by (value, field element). Because the element is the
// position, entry i comes before entry j > i exactly when value[i] <= value[j],
// so 120 value compares give the whole order. We count each entry's
// predecessors into a rank and pick slot k as the entry of rank k with a
// one-hot AND-OR. Slot 0 is the lowest element at the minimum value.
module brd_vnu_sort
  import brd_pkg::*;
(
    input  logic           clk,
    input  logic           compare_valid,
    input  logic           rank_valid,
    input  logic           select_valid,
    input  msg_t [  Q-1:0] value,
    output gf_t  [N_M-1:0] slot_element_q,
    output msg_t [N_M-1:1] slot_value_q
);

  localparam int PAIRS = Q * (Q - 1) / 2;
  localparam int RANK_W = GF_W;

  typedef logic [RANK_W-1:0] rank_t;

  // Bit of the pair (low, high) with low < high
  function automatic int pair_bit(input int low, input int high);
    return low * (2 * Q - low - 1) / 2 + high - low - 1;
  endfunction

  // Pairwise order
  logic [PAIRS-1:0] in_order;
  logic [PAIRS-1:0] in_order_s2;
  msg_t [Q-1:0] value_s2;

  always_comb begin
    for (int low = 0; low < Q; low++) begin
      for (int high = low + 1; high < Q; high++) begin
        in_order[pair_bit(low, high)] = value[low] <= value[high];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid) begin
      in_order_s2 <= in_order;
      value_s2 <= value;
    end
  end

  // Ranks
  logic [Q-1:0][Q-2:0] ahead;
  rank_t [Q-1:0] rank;
  rank_t [Q-1:0] rank_s3;
  msg_t [Q-1:0] value_s3;

  always_comb begin
    for (int entry = 0; entry < Q; entry++) begin
      for (int other = 0; other < Q; other++) begin
        if (other < entry) begin
          ahead[entry][other] = in_order_s2[pair_bit(other, entry)];
        end else if (other > entry) begin
          ahead[entry][other-1] = !in_order_s2[pair_bit(entry, other)];
        end
      end
      rank[entry] = rank_t'($countones(ahead[entry]));
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) begin
      rank_s3  <= rank;
      value_s3 <= value_s2;
    end
  end

  // Slot select
  gf_t  [N_M-1:0] slot_element;
  msg_t [N_M-1:1] slot_value;

  always_comb begin
    slot_element = '0;
    slot_value   = '0;
    for (int slot = 0; slot < N_M; slot++) begin
      for (int entry = 0; entry < Q; entry++) begin
        if (rank_s3[entry] == rank_t'(slot)) begin
          slot_element[slot] |= gf_t'(entry);
        end
      end
    end
    for (int slot = 1; slot < N_M; slot++) begin
      for (int entry = 0; entry < Q; entry++) begin
        if (rank_s3[entry] == rank_t'(slot)) begin
          slot_value[slot] |= value_s3[entry];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      slot_element_q <= slot_element;
      slot_value_q   <= slot_value;
    end
  end

endmodule
