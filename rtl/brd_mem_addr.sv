// Per-bank word addresses of one command window
//
// Lane bank b of block column j holds the symbols c with c mod P = b. The
// window of (layer, group, column) starts at w = (P*group + s) mod Z, so every
// bank reads either word (group + s div P) mod GROUPS of the column or the one
// after it, the second for the banks below s mod P. Both candidates come from
// constant tables indexed by layer and column plus one add of the group, with
// the wrap past GROUPS folded into a second precomputed base.
module brd_mem_addr
  import brd_pkg::*;
#(
    // Column base is (column >> COLUMN_SHIFT) * GROUPS
    parameter int COLUMN_SHIFT = 1,
    parameter int ADDR_W = APP_ADDR_W
) (
    input  layer_t                     layer,
    input  group_t                     group,
    input  col_t                       column,
    output logic   [P-1:0][ADDR_W-1:0] bank_addr
);

  localparam int INDEX_W = LAYER_W + COL_W;
  localparam int ENTRIES = 2 ** INDEX_W;
  localparam int THRESHOLD_W = GROUP_W + 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [THRESHOLD_W-1:0] threshold_t;
  typedef addr_t [ENTRIES-1:0] base_table_t;
  typedef threshold_t [ENTRIES-1:0] threshold_table_t;
  typedef logic [ENTRIES-1:0][P-1:0] mask_table_t;

  // Table lookups
  // Entries for layer 3 and columns past NB_COLS are never addressed and
  // hold zero.
  function automatic bit entry_used(input int index);
    return (index >> COL_W) < NB_ROWS && (index % (2 ** COL_W)) < NB_COLS;
  endfunction

  function automatic int entry_shift(input int index);
    return int'(code_shift(layer_t'(index >> COL_W), col_t'(index % (2 ** COL_W))));
  endfunction

  // Base of the word after adding the group, for the candidate without and
  // with the carry from the banks below s mod P, before or after the wrap.
  // A wrapped base can be negative and is kept modulo 2**ADDR_W, which the
  // add of the group brings back into range.
  function automatic base_table_t make_base(input int carry, input bit wrapped);
    base_table_t table_value;
    for (int index = 0; index < ENTRIES; index++) begin
      table_value[index] = '0;
      if (entry_used(index)) begin
        table_value[index] = addr_t'(((index % (2 ** COL_W)) >> COLUMN_SHIFT) * GROUPS
                                     + entry_shift(index) / P + carry);
        if (wrapped) begin
          table_value[index] = table_value[index] - addr_t'(GROUPS);
        end
      end
    end
    return table_value;
  endfunction

  // The candidate wraps once the group reaches GROUPS - (s div P) - carry
  function automatic threshold_table_t make_threshold(input int carry);
    threshold_table_t table_value;
    for (int index = 0; index < ENTRIES; index++) begin
      table_value[index] = threshold_t'(GROUPS);
      if (entry_used(index)) begin
        table_value[index] = threshold_t'(GROUPS - entry_shift(index) / P - carry);
      end
    end
    return table_value;
  endfunction

  function automatic mask_table_t make_carry_mask();
    mask_table_t table_value;
    for (int index = 0; index < ENTRIES; index++) begin
      for (int bank = 0; bank < P; bank++) begin
        table_value[index][bank] = entry_used(index) && bank < entry_shift(index) % P;
      end
    end
    return table_value;
  endfunction

  localparam base_table_t BASE_KEEP_0 = make_base(0, 1'b0);
  localparam base_table_t BASE_WRAP_0 = make_base(0, 1'b1);
  localparam base_table_t BASE_KEEP_1 = make_base(1, 1'b0);
  localparam base_table_t BASE_WRAP_1 = make_base(1, 1'b1);
  localparam threshold_table_t THRESHOLD_0 = make_threshold(0);
  localparam threshold_table_t THRESHOLD_1 = make_threshold(1);
  localparam mask_table_t CARRY_MASK = make_carry_mask();

  logic [INDEX_W-1:0] index;
  addr_t group_addr;
  threshold_t group_wide;
  addr_t word_0;
  addr_t word_1;

  assign index = {layer, column};
  assign group_addr = addr_t'(group);
  assign group_wide = threshold_t'(group);

  // Both candidate words
  assign word_0 = (group_wide >= THRESHOLD_0[index]) ? BASE_WRAP_0[index] + group_addr
                                                     : BASE_KEEP_0[index] + group_addr;
  assign word_1 = (group_wide >= THRESHOLD_1[index]) ? BASE_WRAP_1[index] + group_addr
                                                     : BASE_KEEP_1[index] + group_addr;

  // Bank select
  always_comb begin
    for (int bank = 0; bank < P; bank++) begin
      bank_addr[bank] = CARRY_MASK[index][bank] ? word_1 : word_0;
    end
  end

endmodule
