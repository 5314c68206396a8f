// Assertions and cover points of brd_eq_core: beat order of the timing
// errors, the held tap and its neighbours, update timing against D_L, and the
// mark's arrival before its chain
module brd_eq_core_checker
  import brd_eq_pkg::*;
#(
    parameter int N_TAPS = 10,
    parameter int QUEUE_DEPTH = 32
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input brd_eq_params_t [READ_SLOTS-1:0]         in_units_params,
    input logic         [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef,
    input logic                                    interp_fir_valid,
    input brd_eq_beat_t                            interp_fir_beat,
    input logic                                    sync_units_valid,
    input brd_eq_mark_t                            sync_units_mark,
    input logic                                    ted_nco_valid,
    input logic         [READ_ID_W-1:0]            ted_nco_read,
    input logic         [   BEAT_W-1:0]            ted_nco_beat,
    input logic                                    lms_nco_resolved,
    // Internal state
    input logic                                    hold_release,
    input logic                                    hold_next_end,
    input logic         [READ_ID_W-1:0]            hold_read,
    input logic         [READ_ID_W-1:0]            hold_next_read,
    input logic         [   BEAT_W-1:0]            hold_beat,
    input logic         [   BEAT_W-1:0]            hold_next_beat,
    input logic                                    chain_valid,
    input logic         [READ_ID_W-1:0]            chain_read,
    input logic         [   BEAT_W-1:0]            chain_beat,
    input logic                                    chain_last,
    input logic                                    chain_modes_current,
    input logic                                    lms_load,
    input logic                                    lms_store,
    input logic                                    lms_take_stored,
    input logic                                    lms_apply,
    input logic         [ N_TAPS-4:0][  ACC_W:0]   lms_single_next,
    input logic                                    lms_dropping,
    input logic                                    lms_pair_fits,
    input logic         [ N_TAPS-4:0][      1:0]   lms_single_leaves,
    input logic         [          1:0][ACC_W-1:0]   lms_pair_acc,
    input logic signed  [        ACC_W-1:0]          lms_pair_step,
    input logic         [  $clog2(QUEUE_DEPTH):0]  lms_stored,
    input logic                                    lms_head_valid,
    input logic         [ GLOBAL_W-1:0]            lms_head_global,
    input logic         [ GLOBAL_W-1:0]            lms_fir_next,
    input logic         [          5:1]            lms_stage_valid,
    input logic         [          5:1]            lms_stage_update,
    input logic         [          5:1][GLOBAL_W-1:0] lms_stage_global,
    input logic         [   N_TAPS-1:0][ACC_W-1:0] lms_acc
);

  localparam int MAIN_TAP = (N_TAPS - 1) / 2;
  localparam int ORDER_DEPTH = 64;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic [READ_ID_W-1:0] read;
    logic [BEAT_W-1:0] beat;
  } entry_t;

  logic interp_fir_formed;

  assign interp_fir_formed = interp_fir_valid && !interp_fir_beat.end_token;

  // Formed beats in order, from the FIR input to their timing errors
  entry_t order_q[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_head_q;
  logic [ORDER_W-1:0] order_tail_q;
  logic [ORDER_W:0] order_count_q;
  longint entered_q;
  longint resolved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
      entered_q     <= 0;
      resolved_q    <= 0;
    end else begin
      if (interp_fir_formed) begin
        order_q[order_tail_q] <= '{read: interp_fir_beat.read, beat: interp_fir_beat.beat};
        order_tail_q <= order_tail_q + 1'b1;
        entered_q <= entered_q + 1;
      end
      if (ted_nco_valid) begin
        order_head_q <= order_head_q + 1'b1;
      end
      if (lms_nco_resolved) begin
        resolved_q <= resolved_q + 1;
      end
      order_count_q <= order_count_q + (ORDER_W + 1)'(interp_fir_formed) -
          (ORDER_W + 1)'(ted_nco_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      interp_fir_formed |-> order_count_q < (ORDER_W + 1)'(ORDER_DEPTH))
  else $error("more than %0d beats between the FIR input and their timing errors", ORDER_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) ted_nco_valid |-> order_count_q != '0)
  else $error("timing error of slot %0d beat %0d without a beat in flight", ted_nco_read,
              ted_nco_beat);

  assert property (@(posedge clk) disable iff (!rst_n)
      ted_nco_valid && order_count_q != '0 |->
      ted_nco_read == order_q[order_head_q].read && ted_nco_beat == order_q[order_head_q].beat)
  else
    $error(
        "timing error of slot %0d beat %0d where slot %0d beat %0d was due",
        ted_nco_read,
        ted_nco_beat,
        order_q[order_head_q].read,
        order_q[order_head_q].beat
    );

  assert property (@(posedge clk) disable iff (!rst_n) lms_nco_resolved |-> resolved_q < entered_q)
  else $error("update resolution %0d before its beat entered the FIR", resolved_q);

  // Items leave the hold in order: the next beat of the read or its end token
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_release |-> hold_next_read == hold_read &&
      (hold_next_end || hold_next_beat == hold_beat + 1'b1))
  else $error("beat %0d of slot %0d followed by another read's item", hold_beat, hold_read);

  // Held tap and the difference of its neighbours
  logic signed [ACC_W:0] neighbour_difference;

  assign neighbour_difference = (ACC_W + 1)'($signed(lms_acc[MAIN_TAP-1])) -
      (ACC_W + 1)'($signed(lms_acc[MAIN_TAP+1]));

  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(lms_load) |-> $stable(lms_acc[MAIN_TAP]))
  else $error("tap %0d changed without a load", MAIN_TAP);

  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(lms_load) |-> $stable(neighbour_difference))
  else $error("the neighbours of tap %0d moved apart without a load", MAIN_TAP);

  // The load of a slot is prepared a cycle ahead, so the slot's registers
  // must hold still in the cycle before its read's first beat
  logic [READ_SLOTS-1:0] previous_load_q;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] previous_coef_q;
  logic [READ_SLOTS-1:0] slot_steady;
  logic [READ_ID_W-1:0] entering_read;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      previous_load_q[slot] <= in_units_params[slot].coef_load;
    end
    previous_coef_q <= in_units_load_coef;
  end

  always_comb begin
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      slot_steady[slot] = previous_load_q[slot] == in_units_params[slot].coef_load &&
          previous_coef_q[slot] == in_units_load_coef[slot];
    end
  end

  assign entering_read = interp_fir_beat.read;

  assert property (@(posedge clk) disable iff (!rst_n)
      interp_fir_formed && interp_fir_beat.first |-> slot_steady[entering_read])
  else $error("slot %0d changed its load in the cycle before its first beat", entering_read);

  // Formed beats arrive with consecutive global numbers
  assert property (@(posedge clk) disable iff (!rst_n)
      interp_fir_formed |-> interp_fir_beat.global_beat == lms_fir_next)
  else $error("beat %0d entered the FIR where beat %0d was next", interp_fir_beat.global_beat,
              lms_fir_next);

  // Updates of beats up to g - D_L have landed when beat g enters the FIR
  logic [GLOBAL_W-1:0] entering_global;
  logic [5:1] stage_late;

  assign entering_global = interp_fir_beat.global_beat;

  always_comb begin
    for (int stage = 1; stage <= 5; stage++) begin
      stage_late[stage] = lms_stage_valid[stage] && lms_stage_update[stage] &&
          GLOBAL_W'(entering_global - lms_stage_global[stage]) >= GLOBAL_W'(D_L);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      interp_fir_formed |-> entered_q < longint'(D_L) || resolved_q > entered_q - D_L)
  else $error("beat %0d entered the FIR before the update of beat g - D_L was resolved",
              entering_global);

  assert property (@(posedge clk) disable iff (!rst_n) interp_fir_formed |-> stage_late == '0)
  else $error("beat %0d entered the FIR while an update of g - D_L or before was in flight",
              entering_global);

  assert property (@(posedge clk) disable iff (!rst_n)
      interp_fir_formed && lms_head_valid |->
      GLOBAL_W'(entering_global - lms_head_global) < GLOBAL_W'(D_L))
  else $error("beat %0d entered the FIR with the update of beat %0d still queued",
              entering_global, lms_head_global);

  assert property (@(posedge clk) disable iff (!rst_n)
      lms_store |-> lms_stored < ($clog2(QUEUE_DEPTH) + 1)'(QUEUE_DEPTH) || lms_take_stored)
  else $error("update queue overflow");

  // The mark of a read arrives before its beat m_f reaches the chain
  // A slot's record ends with the last beat of its read, so the mark of the
  // next read in the slot can arrive before that read's first beat.
  logic [READ_SLOTS-1:0] chain_open_q;
  logic [READ_SLOTS-1:0][BEAT_W-1:0] chain_beat_q;
  logic mark_found;
  logic mark_late_now;
  logic mark_late_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open_q <= '0;
    end else if (chain_valid) begin
      chain_open_q[chain_read] <= !chain_last;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_valid) begin
      chain_beat_q[chain_read] <= chain_beat;
    end
  end

  assign mark_found = sync_units_valid && sync_units_mark.found;
  assign mark_late_now = chain_valid && chain_read == sync_units_mark.read &&
      chain_beat >= sync_units_mark.beat;
  assign mark_late_before = chain_open_q[sync_units_mark.read] &&
      chain_beat_q[sync_units_mark.read] >= sync_units_mark.beat;

  assert property (@(posedge clk) disable iff (!rst_n)
      mark_found |-> !mark_late_now && !mark_late_before)
  else $error("mark of slot %0d at beat %0d arrived after that beat's decisions",
              sync_units_mark.read, sync_units_mark.beat);

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n) lms_apply);
  cover property (@(posedge clk) disable iff (!rst_n) lms_apply && !lms_pair_fits);
  cover property (@(posedge clk) disable iff (!rst_n) lms_load && lms_head_valid);
  cover property (@(posedge clk) disable iff (!rst_n)
      lms_dropping && lms_stage_valid[5] && lms_stage_update[5]);
  cover property (@(posedge clk) disable iff (!rst_n)
      lms_stored > ($clog2(QUEUE_DEPTH) + 1)'(QUEUE_DEPTH / 2));
  cover property (@(posedge clk) disable iff (!rst_n)
      sync_units_valid && sync_units_mark.found && sync_units_mark.offset == 3'd7);
  cover property (@(posedge clk) disable iff (!rst_n)
      sync_units_valid && sync_units_mark.found && sync_units_mark.offset == 3'd0);
  cover property (@(posedge clk) disable iff (!rst_n) hold_release && hold_next_end);

  // A single tap at either end of its accumulator, which the top-level runs
  // do not reach and the core bench does
  logic lms_clamp_high;
  logic lms_clamp_low;

  always_comb begin
    lms_clamp_high = 1'b0;
    lms_clamp_low  = 1'b0;
    for (int index = 0; index < N_TAPS - 3; index++) begin
      if (lms_single_next[index][ACC_W] != lms_single_next[index][ACC_W-1]) begin
        lms_clamp_high |= !lms_single_next[index][ACC_W];
        lms_clamp_low  |= lms_single_next[index][ACC_W];
      end
    end
  end

  c_lms_clamp_high: cover property (@(posedge clk) disable iff (!rst_n) lms_apply && lms_clamp_high);
  c_lms_clamp_low: cover property (@(posedge clk) disable iff (!rst_n) lms_apply && lms_clamp_low);

  // The modes and forced bits of stage 4 are registered from the next state
  // of the mark registers, and must match them as they stand. The bind
  // compares all_data only in DATA beats, the only ones that use it, because
  // the mark registers of a slot without a mark may be unknown.
  assert property (@(posedge clk) disable iff (!rst_n) chain_valid |-> chain_modes_current)
  else $error("timing detector modes of beat %0d differ from the mark registers", chain_beat);

  // The range checks of the accumulators look at the low bits' borrow alone,
  // and must agree with the full differences
  logic lms_leaves_agree;
  logic [1:0][ACC_W:0] lms_pair_next;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      lms_pair_next[side] = (ACC_W + 1)'($signed(lms_pair_acc[side])) - (ACC_W + 1)'(lms_pair_step);
    end
    lms_leaves_agree = lms_pair_fits ==
        (lms_pair_next[0][ACC_W] == lms_pair_next[0][ACC_W-1] &&
         lms_pair_next[1][ACC_W] == lms_pair_next[1][ACC_W-1]);
    for (int index = 0; index < N_TAPS - 3; index++) begin
      if (lms_single_leaves[index] != {lms_single_next[index][ACC_W:ACC_W-1] == 2'b01,
                                       lms_single_next[index][ACC_W:ACC_W-1] == 2'b10}) begin
        lms_leaves_agree = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lms_apply |-> lms_leaves_agree)
  else $error("LMS range check differs from the full difference");

  // The LMS applies its head from two age flags set a cycle ahead, which must
  // match the age of the head as it stands
  logic [GLOBAL_W-1:0] lms_head_age;

  assign lms_head_age = lms_fir_next - lms_head_global;

  assert property (@(posedge clk) disable iff (!rst_n) lms_head_valid && !lms_load |->
      lms_apply == (lms_head_age >= GLOBAL_W'(D_L) ||
                    (interp_fir_valid && !interp_fir_beat.end_token &&
                     lms_head_age == GLOBAL_W'(D_L - 1))))
  else $error("LMS applies its head at the wrong age");

endmodule
