// Layer hazard and iteration bound of brd_sched, with the datapath as a delay line
module brd_formal_sched_hazard
  import brd_pkg::*;
(
    input logic clk,
    input logic term_sched_start,
    input buf_t term_sched_buffer,
    input logic term_sched_continue,
    input logic term_sched_stop,
    input logic out_sched_staging_free
);

  localparam int LAST_LAYER = NB_ROWS - 1;
  localparam int LENGTH = LAT_LAST_TO_WRITE + NB_COLS;
  localparam int POINTER_AT = LAT_LAST_TO_WRITE + 1;
  localparam int PREDICT_AT = LAT_LAST_TO_WRITE - LAT_CMD_TO_RAM - 1;
  localparam int HOLD_W = $clog2(EXT_BANK_HOLD + 1);

  // Iteration bound. Each layer issues its commands with at most one
  // sub-bank hold per group and one more, and each layer after the first
  // starts at the latest when the layer before has retired, DRAIN cycles
  // after its last issue.
  localparam int DRAIN = ROUND_TRIP + LAT_CMD_TO_RAM + 2;
  localparam int ITERATION_BOUND = NB_ROWS * (GROUPS * (NB_COLS + 1) + 1 + DRAIN) - 1;

  // Worst iteration where a layer issues in less than the round trip, so
  // that it never meets its own writes: the head fills in two cycles, and
  // every later layer waits the whole round trip after the last issue of
  // the layer before and then issues without a hold.
  localparam int LAYER_ISSUE = GROUPS * NB_COLS;
  localparam int ITERATION_WORST = 2 + NB_ROWS * (LAYER_ISSUE - 1) + (NB_ROWS - 1) * ROUND_TRIP +
      DRAIN + 1;

  if (LAT_CMD_TO_RAM != 1) begin : gen_bad_latency
    $error("brd_formal_sched_hazard: built for LAT_CMD_TO_RAM = 1");
  end
  if (LAYER_ISSUE >= ROUND_TRIP) begin : gen_bad_layer
    $error("brd_formal_sched_hazard: a layer must issue in less than the round trip");
  end

  // Reset in the first cycle only. The bound starts without a reset, at an
  // iteration start that the lemmas of the hazard proof allow.
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

`ifdef BRD_FORMAL_SCHED_BOUND
  assign rst_n = 1'b1;
`else
  assign rst_n = !first;
`endif

  // Unit under proof
  logic sched_term_iter_done;
  logic sched_cmd_valid;
  issue_cmd_t sched_cmd;
  logic pointer_valid;
  issue_cmd_t pointer_ctx;

  brd_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .term_sched_start       (term_sched_start),
      .term_sched_buffer      (term_sched_buffer),
      .term_sched_continue    (term_sched_continue),
      .term_sched_stop        (term_sched_stop),
      .sched_term_iter_done   (sched_term_iter_done),
      .mem_sched_retire_valid (pointer_valid),
      .mem_sched_retire_seq   (pointer_ctx.seq),
      .mem_sched_retire_layer (pointer_ctx.layer),
      .mem_sched_retire_group (pointer_ctx.group),
      .mem_sched_retire_column(pointer_ctx.column),
      .out_sched_staging_free (out_sched_staging_free),
      .sched_cmd_valid        (sched_cmd_valid),
      .sched_cmd              (sched_cmd)
  );

  // Retire side
  logic [LENGTH:0] line_valid;
  issue_cmd_t [LENGTH:0] line_cmd;
  logic write_valid;
  issue_cmd_t write_ctx;

  brd_formal_retire_model u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_cmd_valid(sched_cmd_valid),
      .sched_cmd      (sched_cmd),
      .line_valid     (line_valid),
      .line_cmd       (line_cmd),
      .write_valid    (write_valid),
      .write_ctx      (write_ctx),
      .pointer_valid  (pointer_valid),
      .pointer_ctx    (pointer_ctx)
  );

  // Termination handshake
  logic running;
  logic deciding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      deciding <= 1'b0;
    end else begin
      if (term_sched_start) running <= 1'b1;
      if (term_sched_stop) running <= 1'b0;
      if (sched_term_iter_done) deciding <= 1'b1;
      if (term_sched_continue || term_sched_stop) deciding <= 1'b0;
    end
  end

  always_comb begin
    m_start_idle : assume (!term_sched_start || (rst_n && !running));
    m_buffer_range : assume (int'(term_sched_buffer) < NUM_CH_BUF);
    m_decision :
    assume (!(term_sched_continue || term_sched_stop) ||
            (rst_n && deciding && !(term_sched_continue && term_sched_stop)));
  end

  typedef logic [HOLD_W-1:0] hold_t;

  // Places in the walk
  typedef struct packed {
    seq_t   seq;
    layer_t layer;
    group_t group;
  } place_t;

  typedef struct packed {
    layer_t layer;
    group_t group;
    col_t   column;
  } position_t;

  function automatic place_t next_place(input place_t place);
    place_t result;
    result = place;
    if (int'(place.group) != GROUPS - 1) begin
      result.group = place.group + group_t'(1);
    end else begin
      result.group = '0;
      result.layer = (int'(place.layer) == LAST_LAYER) ? '0 : place.layer + layer_t'(1);
      result.seq = place.seq + seq_t'(1);
    end
    return result;
  endfunction

  function automatic place_t prev_place(input place_t place);
    place_t result;
    result = place;
    if (place.group != '0) begin
      result.group = place.group - group_t'(1);
    end else begin
      result.group = group_t'(GROUPS - 1);
      result.layer = (place.layer == '0) ? layer_t'(LAST_LAYER) : place.layer - layer_t'(1);
      result.seq = place.seq - seq_t'(1);
    end
    return result;
  endfunction

  function automatic position_t next_position(input position_t position);
    position_t result;
    result = position;
    if (int'(position.column) != NB_COLS - 1) begin
      result.column = position.column + col_t'(1);
    end else begin
      result.column = '0;
      if (int'(position.group) != GROUPS - 1) begin
        result.group = position.group + group_t'(1);
      end else begin
        result.group = '0;
        result.layer = (int'(position.layer) == LAST_LAYER) ? '0 : position.layer + layer_t'(1);
      end
    end
    return result;
  endfunction

  function automatic place_t place_of(input issue_cmd_t cmd);
    place_t result;
    result.seq = cmd.seq;
    result.layer = cmd.layer;
    result.group = cmd.group;
    return result;
  endfunction

  // Tables, built at elaboration so that the proof compares small indices
  localparam int WATCH_INDEX_W = LAYER_W + COL_W + ROW_W;
  localparam int NEED_INDEX_W = LAYER_W + GROUP_W + COL_W;

  typedef group_t [2**WATCH_INDEX_W-1:0] watch_table_t;
  typedef group_t [2**NEED_INDEX_W-1:0] need_table_t;

  // Group of a layer whose window holds symbol c of block column j
  function automatic watch_table_t make_watch_table();
    watch_table_t table_value;
    int layer;
    int column;
    int symbol;
    for (int index = 0; index < 2 ** WATCH_INDEX_W; index++) begin
      layer = index >> (COL_W + ROW_W);
      column = (index >> ROW_W) % (2 ** COL_W);
      symbol = index % (2 ** ROW_W);
      table_value[index] = '0;
      if (layer < NB_ROWS && column < NB_COLS && symbol < Z) begin
        table_value[index] =
            group_t'(((symbol + Z - int'(code_shift(layer_t'(layer), col_t'(column)))) % Z) / P);
      end
    end
    return table_value;
  endfunction

  // Group of the layer before whose retire of a column a read must wait, the
  // later of the one or two groups that wrote the symbols of the read
  function automatic need_table_t make_need_table();
    need_table_t table_value;
    int layer;
    int group;
    int column;
    int previous;
    int distance;
    int first;
    int second;
    for (int index = 0; index < 2 ** NEED_INDEX_W; index++) begin
      layer = index >> (GROUP_W + COL_W);
      group = (index >> COL_W) % (2 ** GROUP_W);
      column = index % (2 ** COL_W);
      table_value[index] = '0;
      if (layer < NB_ROWS && group < GROUPS && column < NB_COLS) begin
        previous = (layer + NB_ROWS - 1) % NB_ROWS;
        distance = (int'(code_shift(layer_t'(layer), col_t'(column))) + Z -
                    int'(code_shift(layer_t'(previous), col_t'(column)))) % Z;
        first = ((P * group + distance) % Z) / P;
        second = (first + 1) % GROUPS;
        table_value[index] = group_t'((distance % P == 0 || second == 0) ? first : second);
      end
    end
    return table_value;
  endfunction

  localparam watch_table_t WATCH_TABLE = make_watch_table();
  localparam need_table_t NEED_TABLE = make_need_table();

  function automatic group_t need_group(input position_t position);
    return NEED_TABLE[{position.layer, position.group, position.column}];
  endfunction

  // Watched symbol, an arbitrary constant, so the proof holds for every one
  col_t watch_column;
  row_t watch_symbol;

  always_ff @(posedge clk) begin
    watch_column <= watch_column;
    watch_symbol <= watch_symbol;
  end

  always_comb begin
    m_watch_in_code : assume (int'(watch_symbol) < Z && int'(watch_column) < NB_COLS);
  end

  function automatic group_t watch_group(input layer_t layer);
    return WATCH_TABLE[{layer, watch_column, watch_symbol}];
  endfunction

  function automatic logic window_has_watch(input issue_cmd_t cmd);
    return cmd.column == watch_column && cmd.group == watch_group(cmd.layer);
  endfunction

  // Last APP write, and the sequence number of the last write of the watched
  // symbol. After reset the last write reads as the end of layer 2 with the
  // sequence number before 0, as the retire pointer of brd_sched does.
  issue_cmd_t last_write;
  seq_t last_seq;
  logic last_known;
  logic last_write_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write <= '0;
      last_write.seq <= '1;
      last_write.layer <= layer_t'(LAST_LAYER);
      last_write.group <= group_t'(GROUPS - 1);
      last_write.column <= col_t'(NB_COLS - 1);
      last_known <= 1'b0;
    end else if (write_valid) begin
      last_write <= '0;
      last_write.seq <= write_ctx.seq;
      last_write.layer <= write_ctx.layer;
      last_write.group <= write_ctx.group;
      last_write.column <= write_ctx.column;
      if (window_has_watch(write_ctx)) last_known <= 1'b1;
    end
    if (write_valid && window_has_watch(write_ctx)) begin
      last_seq <= write_ctx.seq;
    end
  end

  assign last_write_reset = last_write.seq == '1 && int'(last_write.layer) == LAST_LAYER &&
      int'(last_write.group) == GROUPS - 1 && int'(last_write.column) == NB_COLS - 1;

  // Command in the cycle its APP read reaches the RAM
  logic read_valid;
  issue_cmd_t read_now;
  logic read_checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= sched_cmd_valid;
    end
    read_now <= sched_cmd;
  end

  assign read_checked = read_valid && !read_now.channel_src && window_has_watch(read_now);

  // State of the unit
  position_t walk_s0;
  position_t walk_s1;
  position_t head;
  place_t head_place;
  logic state_idle;
  logic state_run;
  logic state_drain;
  logic state_decide;

  assign walk_s0 = '{u_sched.walk_layer_s0, u_sched.walk_group_s0, u_sched.walk_column_s0};
  assign walk_s1 = '{u_sched.walk_layer_s1, u_sched.walk_group_s1, u_sched.walk_column_s1};
  assign head = '{u_sched.head_layer_s2, u_sched.head_group_s2, u_sched.head_column_s2};
  assign head_place = '{u_sched.issue_seq, u_sched.head_layer_s2, u_sched.head_group_s2};

  assign state_idle = 2'(u_sched.state) == 2'd0;
  assign state_run = 2'(u_sched.state) == 2'd1;
  assign state_drain = 2'(u_sched.state) == 2'd2;
  assign state_decide = 2'(u_sched.state) == 2'd3;

  // Induction lemmas. The generator stages hold consecutive places of the
  // walk with the flags and interlock target of their place.
  logic lemma_walk;

  always_comb begin
    lemma_walk = int'(walk_s0.layer) < NB_ROWS && int'(walk_s0.group) < GROUPS &&
        int'(walk_s0.column) < NB_COLS &&
        u_sched.issue_seq_before == u_sched.issue_seq - seq_t'(1);
    if (u_sched.walk_valid_s1) begin
      if (walk_s0 != next_position(walk_s1)) lemma_walk = 1'b0;
      if (u_sched.walk_last_col_s1 != (int'(walk_s1.column) == NB_COLS - 1)) lemma_walk = 1'b0;
      if (u_sched.walk_last_group_s1 != (int'(walk_s1.group) == GROUPS - 1)) lemma_walk = 1'b0;
      if (u_sched.need_group_s1 != need_group(walk_s1)) lemma_walk = 1'b0;
    end else if (walk_s0 != '0 || u_sched.head_valid_s2) begin
      lemma_walk = 1'b0;
    end
    if (u_sched.head_valid_s2) begin
      if (walk_s1 != next_position(head)) lemma_walk = 1'b0;
      if (u_sched.head_first_col_s2 != (head.column == '0)) lemma_walk = 1'b0;
      if (u_sched.head_last_col_s2 != (int'(head.column) == NB_COLS - 1)) lemma_walk = 1'b0;
      if (u_sched.head_last_group_s2 != (int'(head.group) == GROUPS - 1)) lemma_walk = 1'b0;
      if (u_sched.head_layer_start_s2 != (head.column == '0 && head.group == '0)) begin
        lemma_walk = 1'b0;
      end
      if (u_sched.head_need_group_s2 != need_group(head)) lemma_walk = 1'b0;
    end else if (u_sched.walk_valid_s1 && walk_s1 != '0) begin
      lemma_walk = 1'b0;
    end
  end

  // Nothing is issued before the head is filled, the head waits at the start
  // of layer 0 between iterations, and the pulses follow the state
  logic lemma_state;

  assign lemma_state =
      (u_sched.head_valid_s2 ||
       (u_sched.issue_seq == '0 && line_valid == '0 && (state_idle || state_run) &&
        !last_known && last_write_reset)) &&
      (state_run || (head == '0 && (state_drain || !sched_cmd_valid))) &&
      (!(state_idle || state_decide) || line_valid == '0) &&
      running == !state_idle && deciding == (state_decide && !sched_term_iter_done) &&
      (!sched_term_iter_done || state_decide);

  // The last command issued is the place before the head
  position_t cmd_position;
  logic lemma_command;

  assign cmd_position = '{sched_cmd.layer, sched_cmd.group, sched_cmd.column};

  assign lemma_command =
      !sched_cmd_valid ||
      (u_sched.head_valid_s2 && next_position(cmd_position) == head &&
       sched_cmd.seq == ((head.column == '0 && head.group == '0) ?
                         u_sched.issue_seq - seq_t'(1) : u_sched.issue_seq) &&
       sched_cmd.first_col == (sched_cmd.column == '0) &&
       sched_cmd.last_col == (int'(sched_cmd.column) == NB_COLS - 1) &&
       sched_cmd.channel_src == (u_sched.attempt_first_iter && sched_cmd.layer == '0));

  // The groups on the delay line follow the last write one by one in walk
  // order, NB_COLS or more cycles apart, and the head follows the newest. A
  // group being written sits where its column says.
  place_t written_place;
  logic lemma_line;

  assign written_place = place_of(last_write);

  always_comb begin
    place_t expected;
    logic shown;
    lemma_line = int'(last_write.layer) < NB_ROWS;
    shown = line_valid[POINTER_AT+int'(last_write.column)];
    if (!shown && int'(last_write.column) != NB_COLS - 1) lemma_line = 1'b0;
    expected = shown ? written_place : next_place(written_place);
    for (int position = LENGTH; position >= 0; position--) begin
      if (line_valid[position]) begin
        if (place_of(line_cmd[position]) != expected) lemma_line = 1'b0;
        if (int'(line_cmd[position].layer) >= NB_ROWS) lemma_line = 1'b0;
        for (int later = position + 1; later < position + NB_COLS && later <= LENGTH; later++) begin
          if (line_valid[later]) lemma_line = 1'b0;
        end
        if (u_sched.head_valid_s2 && position < NB_COLS - 1 && col_t'(position) < head.column) begin
          lemma_line = 1'b0;
        end
        expected = next_place(expected);
      end
    end
    if (u_sched.head_valid_s2 && expected != head_place) lemma_line = 1'b0;
    for (int column = 0; column < NB_COLS; column++) begin
      if (line_valid[POINTER_AT+column] && int'(last_write.column) != column) lemma_line = 1'b0;
    end
  end

  // The pointer of brd_sched, new or held, is the last write, and while a
  // new one shows, the held one is the write before it
  typedef logic [SEQ_W+GROUP_W+COL_W-1:0] pointer_t;

  pointer_t seen_pointer;
  pointer_t held_pointer;
  pointer_t written_pointer;
  pointer_t before_pointer;
  place_t before_place;
  logic lemma_pointer;

  assign seen_pointer = {pointer_ctx.seq, pointer_ctx.group, pointer_ctx.column};
  assign held_pointer = {u_sched.held_seq, u_sched.held_group, u_sched.held_column};
  assign written_pointer = {last_write.seq, last_write.group, last_write.column};
  assign before_place = prev_place(written_place);
  assign before_pointer = (last_write.column == '0) ?
      {before_place.seq, before_place.group, col_t'(NB_COLS - 1)} :
      {last_write.seq, last_write.group, last_write.column - col_t'(1)};

  assign lemma_pointer = pointer_valid ?
      seen_pointer == written_pointer && held_pointer == before_pointer :
      held_pointer == written_pointer;

  // The watched symbol carries the sequence number of the last write's layer
  // once that layer has passed it, otherwise the one before. Before its
  // first write, the last write is the reset value or in layer 0 of the first
  // attempt, and every read of layer 0 comes from the channel buffer.
  logic watch_passed;
  logic lemma_watch;

  assign watch_passed = watch_group(last_write.layer) < last_write.group ||
      (watch_group(last_write.layer) == last_write.group && watch_column <= last_write.column);

  assign lemma_watch = last_known ?
      last_seq == (watch_passed ? last_write.seq : last_write.seq - seq_t'(1)) :
      (last_write_reset || (last_write.seq == '0 && last_write.layer == '0 && !watch_passed)) &&
      (state_idle || (state_run && u_sched.attempt_first_iter));

  // A group is issued only once the layer before has reached the last write,
  // so the groups in flight are at most one layer ahead of it and the head at
  // most two. An iteration starts drained, so while it runs the last write is
  // of this iteration or the end of the one before.
  logic lemma_window;

  always_comb begin
    lemma_window = !u_sched.head_valid_s2 ||
        (head_place.seq - last_write.seq <= seq_t'(2) &&
         (!state_run || head_place.seq - last_write.seq <= seq_t'(head.layer) + seq_t'(1)));
    for (int position = 0; position <= LENGTH; position++) begin
      if (line_valid[position] && line_cmd[position].seq - last_write.seq > seq_t'(1)) begin
        lemma_window = 1'b0;
      end
    end
  end

  // The retire prediction of brd_sched is the delay line, and an extrinsic
  // bank still held was taken by the group on the line HOLD - 1 - count
  // cycles back
  logic lemma_predict;

  always_comb begin
    lemma_predict = u_sched.predict_delay == line_valid[PREDICT_AT-1:0] &&
        u_sched.predict_write_active == |line_valid[PREDICT_AT+NB_COLS-1:PREDICT_AT] &&
        int'(u_sched.ext_bank_next) < NUM_EXT_BANKS;
    for (int column = 0; column < NB_COLS; column++) begin
      if (line_valid[PREDICT_AT+column] && int'(u_sched.predict_write_column) != column) begin
        lemma_predict = 1'b0;
      end
    end
    for (int bank = 0; bank < NUM_EXT_BANKS; bank++) begin
      if (u_sched.ext_hold_count[bank] > hold_t'(EXT_BANK_HOLD - 1)) lemma_predict = 1'b0;
      for (int count = 1; count < EXT_BANK_HOLD; count++) begin
        if (int'(u_sched.ext_hold_count[bank]) == count && !line_valid[EXT_BANK_HOLD-1-count]) begin
          lemma_predict = 1'b0;
        end
      end
    end
  end

`ifndef BRD_FORMAL_SCHED_BOUND

  // A read sees every write of an earlier cycle, so the symbol must already
  // carry the sequence number of the layer before
  always_comb begin
    a_read_after_retire :
    assert (!(rst_n && read_checked) || (last_known && last_seq == read_now.seq - seq_t'(1)));

    a_sub_bank :
    assert (!(rst_n && read_valid && !read_now.channel_src && write_valid &&
              read_now.column[0] == write_ctx.column[0]));
  end

  always_comb begin
    a_lemma_walk : assert (!rst_n || lemma_walk);
    a_lemma_state : assert (!rst_n || lemma_state);
    a_lemma_command : assert (!rst_n || lemma_command);
    a_lemma_line : assert (!rst_n || lemma_line);
    a_lemma_pointer : assert (!rst_n || lemma_pointer);
    a_lemma_watch : assert (!rst_n || lemma_watch);
    a_lemma_window : assert (!rst_n || lemma_window);
    a_lemma_predict : assert (!rst_n || lemma_predict);
  end

  // Reachability: a checked read of layer 1, which reads what layer 0 wrote
  always_comb begin
    c_layer1_read : cover (rst_n && read_checked && read_now.layer == layer_t'(1));
  end

`else

  // Every iteration starts at a start or continue pulse in a state that the
  // lemmas of the hazard proof allow. The sequence number and the next
  // extrinsic bank are fixed there, because left free they make the search
  // far slower. The shift proof shows that their values do not change the
  // timing of the unit.
  always_comb begin
    if (first) begin
      m_iteration_start :
      assume (lemma_walk && lemma_state && lemma_command && lemma_line && lemma_pointer &&
              lemma_window && lemma_predict &&
              ((state_idle && term_sched_start) || (state_decide && term_sched_continue)));
      m_iteration_symmetry : assume (u_sched.issue_seq == '0 && u_sched.ext_bank_next == '0);
    end
  end

  // Only the first iteration of the trace is checked, so no pulse follows
  always_comb begin
    if (!first) begin
      m_one_iteration : assume (!(term_sched_start || term_sched_continue || term_sched_stop));
    end
  end

  // Cycles from the start or continue pulse, not counting those in which the
  // staging holds the first command of layer 2. That is fewer than the cycles
  // in which the staging is busy, so the bound also holds for those. The
  // worst case is checked, which is below the formula of the checker.
  localparam int AGE_W = $clog2(ITERATION_BOUND + 2);

  logic iteration_open;
  logic [AGE_W-1:0] iteration_age;

  always_ff @(posedge clk) begin
    if (first) begin
      iteration_open <= 1'b1;
      iteration_age  <= AGE_W'(1);
    end else if (sched_term_iter_done) begin
      iteration_open <= 1'b0;
    end else if (iteration_open && u_sched.staging_ok &&
                 iteration_age != AGE_W'(ITERATION_WORST + 1)) begin
      iteration_age <= iteration_age + AGE_W'(1);
    end
  end

  always_comb begin
    a_iteration_bound :
    assert (first || !iteration_open || int'(iteration_age) <= ITERATION_WORST);
    c_layer1_issue : cover (!first && sched_cmd_valid && sched_cmd.layer == layer_t'(1));
  end

`endif

endmodule
