// Proofs of the partial sort of brd_vnu with free messages
//
// The list order is proved in steps, one define each, so that every solver
// run stays small. A lemma group is asserted by the one step that owns it and
// assumed by the later steps that need it, as the table below says.
module brd_formal_vnu_sort
  import brd_pkg::*;
(
    input logic         clk,
    input logic         compare_valid,
    input msg_t [Q-1:0] value
);

  localparam int KEY_W = W_M + GF_W;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [Q-1:0][Q-1:0] relation_t;

  typedef struct packed {
    logic out;
    gf_t  entry;
  } player_t;

  // Lemma groups of each step
  // MESSAGE   the rank stage holds the message of value_pipe[1]
  // COMPARE   its compares are those of the message keys
  // TRANSITIVE  its compares are transitive
  // COUNT     counting facts of the rank adders
  // WINNER    tournament winners over the compares
  // KEY       lower key, lower rank
  // TAKEN     ranks 0 to N_M - 1 taken, one slot a task
  // LIST      the list order, vnu_order
`ifdef BRD_FORMAL_VNU_PIPE
  localparam bit MESSAGE = 1, COMPARE = 1, TRANSITIVE = 0, COUNT = 0, WINNER = 0;
  localparam bit KEY = 0, TAKEN = 0, LIST = 0;
`elsif BRD_FORMAL_VNU_TRANSITIVE
  localparam bit MESSAGE = 0, COMPARE = 0, TRANSITIVE = 1, COUNT = 0, WINNER = 0;
  localparam bit KEY = 0, TAKEN = 0, LIST = 0;
`elsif BRD_FORMAL_VNU_COUNT
  localparam bit MESSAGE = 0, COMPARE = 0, TRANSITIVE = 0, COUNT = 1, WINNER = 0;
  localparam bit KEY = 0, TAKEN = 0, LIST = 0;
`elsif BRD_FORMAL_VNU_WINNER
  localparam bit MESSAGE = 0, COMPARE = 0, TRANSITIVE = 1, COUNT = 0, WINNER = 1;
  localparam bit KEY = 0, TAKEN = 0, LIST = 0;
`elsif BRD_FORMAL_VNU_KEY_ORDER
  localparam bit MESSAGE = 0, COMPARE = 0, TRANSITIVE = 1, COUNT = 1, WINNER = 0;
  localparam bit KEY = 1, TAKEN = 0, LIST = 0;
`elsif BRD_FORMAL_VNU_TAKEN
  localparam bit MESSAGE = 0, COMPARE = 0, TRANSITIVE = 0, COUNT = 1, WINNER = 1;
  localparam bit KEY = 0, TAKEN = 1, LIST = 0;
`else
  localparam bit MESSAGE = 1, COMPARE = 0, TRANSITIVE = 0, COUNT = 0, WINNER = 0;
  localparam bit KEY = 1, TAKEN = 1, LIST = 1;
`endif

  // Owner of each group
`ifdef BRD_FORMAL_VNU_COMPARE
  `define BRD_COMPARE_LEMMA assert
`else
  `define BRD_COMPARE_LEMMA assume
`endif

`ifdef BRD_FORMAL_VNU_RANK
  `define BRD_RANK_LEMMA assert
`else
  `define BRD_RANK_LEMMA assume
`endif

`ifdef BRD_FORMAL_VNU_KEY
  `define BRD_KEY_LEMMA assert
`else
  `define BRD_KEY_LEMMA assume
`endif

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

  // Message of each stage beside the pipeline
  msg_t [3:1][Q-1:0] value_pipe;

  always_ff @(posedge clk) begin
    value_pipe <= {value_pipe[2:1], value};
  end

  // Key order of a message, [x][y] when entry x comes before entry y
  function automatic relation_t key_order(input msg_t [Q-1:0] message);
    relation_t order;
    for (int x = 0; x < Q; x++) begin
      for (int y = 0; y < Q; y++) begin
        order[x][y] = key_t'({message[x], gf_t'(x)}) < key_t'({message[y], gf_t'(y)});
      end
    end
    return order;
  endfunction

  relation_t message_order;

  assign message_order = key_order(value_pipe[1]);

  // Compares of the rank stage, earlier[e][o] when o is counted ahead of e
  relation_t earlier;

  always_comb begin
    for (int entry = 0; entry < Q; entry++) begin
      for (int other = 0; other < Q; other++) begin
        earlier[entry][other] = (other == entry) ? 1'b0 :
            u_sort.ahead[entry][(other < entry) ? other : other - 1];
      end
    end
  end

  // Compares, vnu_compare
  if (MESSAGE) begin : gen_message
    always_comb begin
      if (rank_valid) l_message : `BRD_COMPARE_LEMMA (u_sort.value_s2 == value_pipe[1]);
    end
  end

  for (genvar entry = 0; entry < Q; entry++) begin : gen_compare
    for (genvar other = 0; other < Q; other++) begin : gen_other
      if (COMPARE) begin : gen_lemma
        always_comb begin
          if (rank_valid) l_compare : `BRD_COMPARE_LEMMA (
              earlier[entry][other] == message_order[other][entry]);
        end
      end
    end
  end

  for (genvar first = 0; first < Q; first++) begin : gen_transitive
    for (genvar second = 0; second < Q; second++) begin : gen_second
      for (genvar third = 0; third < Q; third++) begin : gen_third
        if (TRANSITIVE && first != second && second != third && first != third) begin : gen_lemma
          always_comb begin
            if (rank_valid) l_transitive : `BRD_COMPARE_LEMMA (
                !earlier[second][first] || !earlier[third][second] || earlier[third][first]);
          end
        end
      end
    end
  end

  // Counting, vnu_rank
  // For any compares: no entry ahead gives rank 0, a strictly larger set
  // ahead a larger rank, and exactly one more entry ahead a rank one higher.
  for (genvar first = 0; first < Q; first++) begin : gen_count
    if (COUNT) begin : gen_zero
      always_comb l_rank_zero : `BRD_RANK_LEMMA (earlier[first] != '0 || u_sort.rank[first] == '0);
    end

    for (genvar second = 0; second < Q; second++) begin : gen_second
      if (COUNT && first != second) begin : gen_lemma
        localparam logic [Q-1:0] OTHERS = ~((Q'(1) << first) | (Q'(1) << second));

        logic first_ahead;
        logic subset;
        logic one_more;

        assign first_ahead = earlier[second][first] && !earlier[first][second];
        assign subset = (earlier[first] & ~earlier[second] & OTHERS) == '0;
        assign one_more = ((earlier[first] ^ earlier[second]) & OTHERS) == '0;

        always_comb l_rank_subset : `BRD_RANK_LEMMA (
            !(first_ahead && subset) || u_sort.rank[first] < u_sort.rank[second]);
        always_comb l_rank_one_more : `BRD_RANK_LEMMA (
            !(first_ahead && one_more) || u_sort.rank[second] == u_sort.rank[first] + 1'b1);
      end
    end
  end

  // Tournaments, vnu_rank
  // least[k] wins over the entries not picked for slots below k. It is new and
  // comes before every entry still left.
  function automatic player_t winner(input player_t left, input player_t right,
                                     input relation_t order);
    if (left.out) return right;
    if (right.out) return left;
    return order[right.entry][left.entry] ? left : right;
  endfunction

  function automatic player_t tournament(input logic [Q-1:0] outside, input relation_t order);
    player_t [Q-1:0] level;
    for (int entry = 0; entry < Q; entry++) level[entry] = '{outside[entry], gf_t'(entry)};
    for (int width = Q / 2; width >= 1; width /= 2) begin
      for (int node = 0; node < width; node++) begin
        level[node] = winner(level[2*node], level[2*node+1], order);
      end
    end
    return level[0];
  endfunction

  gf_t [N_M-1:0] least;
  logic [N_M:0][Q-1:0] picked;

  always_comb begin
    picked[0] = '0;
    for (int slot = 0; slot < N_M; slot++) begin
      player_t best;
      best = tournament(picked[slot], earlier);
      least[slot] = best.entry;
      picked[slot+1] = picked[slot];
      picked[slot+1][best.entry] = 1'b1;
    end
  end

  for (genvar slot = 0; slot < N_M; slot++) begin : gen_winner
    if (WINNER) begin : gen_new
      always_comb l_winner_new : `BRD_RANK_LEMMA (!picked[slot][least[slot]]);
    end

    for (genvar other = 0; other < Q; other++) begin : gen_other
      if (WINNER) begin : gen_lemma
        always_comb begin
          if (rank_valid) l_winner : `BRD_RANK_LEMMA (
              picked[slot+1][other] || earlier[other][least[slot]]);
        end
      end
    end
  end

  // Ranks against keys, vnu_key
  for (genvar first = 0; first < Q; first++) begin : gen_key
    for (genvar second = 0; second < Q; second++) begin : gen_second
      if (KEY && first != second) begin : gen_lemma
        always_comb begin
          if (rank_valid) l_key_rank : `BRD_KEY_LEMMA (
              !message_order[first][second] || u_sort.rank[first] < u_sort.rank[second]);
        end
      end
    end
  end

  // The tournament winners are the witnesses of the taken ranks. A slot task
  // assumes the slots below it, as proved by their own tasks.
  for (genvar slot = 0; slot < N_M; slot++) begin : gen_taken
    logic taken;

    always_comb begin
      taken = 1'b0;
      for (int entry = 0; entry < Q; entry++) begin
        if (u_sort.rank[entry] == GF_W'(slot)) taken = 1'b1;
      end
    end

`ifdef BRD_FORMAL_VNU_SLOT
    if (slot < `BRD_FORMAL_VNU_SLOT) begin : gen_below
      always_comb begin
        if (rank_valid) l_rank_least : assume (u_sort.rank[least[slot]] == GF_W'(slot));
      end
    end else if (slot == `BRD_FORMAL_VNU_SLOT) begin : gen_slot
      always_comb begin
        if (rank_valid) l_rank_least : assert (u_sort.rank[least[slot]] == GF_W'(slot));
      end
      always_comb begin
        if (rank_valid) l_rank_taken : assert (taken);
      end
    end
`else
    if (TAKEN) begin : gen_lemma
      always_comb begin
        if (rank_valid) l_rank_taken : `BRD_KEY_LEMMA (taken);
      end
    end
`endif
  end

  // Reachability of each step: a tie decided by the element, an entry with
  // every other ahead, the last element winning slot 0, and a higher
  // element ahead of a lower one
  always_comb begin
    if (rank_valid) begin
`ifdef BRD_FORMAL_VNU_COMPARE
      c_compare_tie : cover (value_pipe[1][3] == value_pipe[1][2] && earlier[3][2]);
`endif
`ifdef BRD_FORMAL_VNU_RANK
      c_winner_last : cover (least[0] == gf_t'(Q - 1) && u_sort.rank[Q-1] == '0);
`endif
`ifdef BRD_FORMAL_VNU_KEY
      c_key_ahead : cover (message_order[Q-1][0] && u_sort.rank[Q-1] == '0);
`endif
    end
  end

  // List order, vnu_order
  if (LIST) begin : gen_list
    msg_t [Q-1:0] message;
    relation_t list_order;
    logic [Q-1:0] listed;
    logic boundary_tie;

    assign message = value_pipe[3];
    assign list_order = key_order(message);

    always_comb begin
      listed = '0;
      for (int slot = 0; slot < N_M; slot++) listed[slot_element[slot]] = 1'b1;
    end

    for (genvar slot = 0; slot < N_M - 1; slot++) begin : gen_order
      always_comb begin
        if (list_valid) a_slot_order : assert (list_order[slot_element[slot]][slot_element[slot+1]]);
      end
    end

    for (genvar slot = 1; slot < N_M; slot++) begin : gen_value
      always_comb begin
        if (list_valid) a_slot_value : assert (slot_value[slot] == message[slot_element[slot]]);
      end
    end

    for (genvar element = 0; element < Q; element++) begin : gen_left_out
      always_comb begin
        if (list_valid) a_left_out : assert (
            listed[element] || list_order[slot_element[N_M-1]][element]);
      end
    end

    // Reachability: a tie at the list boundary, left to the element order
    always_comb begin
      boundary_tie = 1'b0;
      for (int element = 0; element < Q; element++) begin
        if (!listed[element] && message[element] == slot_value[N_M-1]) boundary_tie = 1'b1;
      end
    end

    always_comb begin
      if (list_valid) c_boundary_tie : cover (boundary_tie);
    end
  end

endmodule
