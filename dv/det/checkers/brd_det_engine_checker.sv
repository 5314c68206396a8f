// Assertions and cover points of brd_det_engine: slot ownership, the write
// pointer, the alpha and output buffers, release and the reliability rule
module brd_det_engine_checker
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               in_engine_wr_en,
    input logic                                               in_engine_wr_slot,
    input logic           [       ROW_W-1:0]                  in_engine_wr_row,
    input logic                                               in_engine_open,
    input logic                                               in_engine_open_slot,
    input logic                                               in_engine_close,
    input logic                                               in_engine_close_slot,
    input brd_det_close_t                                     in_engine_close_info,
    input logic           [             1:0]                  engine_in_release,
    input logic           [             1:0]                  engine_out_ready,
    input logic                                               out_engine_rd_en,
    input logic                                               out_engine_rd_slot,
    input logic                                               out_engine_rd_done,
    // Internal state
    input logic           [             1:0]                  slot_closed,
    input logic           [             1:0]                  slot_bwd_started,
    input logic           [             1:0]                  slot_fwd_done,
    input logic           [             1:0]                  out_busy,
    input logic                                               fwd_active,
    input logic                                               fwd_issue,
    input logic                                               fwd_start,
    input logic                                               fwd_start_slot,
    input logic                                               fwd_rd_en,
    input logic                                               fwd_rd_slot,
    input logic           [       ROW_W-1:0]                  fwd_rd_row,
    input logic                                               fwd_alpha_wr_en,
    input logic                                               fwd_alpha_wr_slot,
    input logic           [ $clog2(W/4)-1:0]                  fwd_alpha_wr_addr,
    input logic                                               bwd_active,
    input logic                                               bwd_slot,
    input logic                                               bwd_start,
    input logic                                               bwd_start_slot,
    input logic                                               bwd_release,
    input logic                                               bwd_release_slot,
    input logic                                               bwd_rd_en,
    input logic                                               bwd_rd_slot,
    input logic           [       ROW_W-1:0]                  bwd_rd_row,
    input logic                                               bwd_alpha_rd_en,
    input logic                                               bwd_alpha_rd_slot,
    input logic           [ $clog2(W/4)-1:0]                  bwd_alpha_rd_addr,
    input logic                                               bwd_alpha_done,
    input logic                                               soft_wr_en,
    input logic                                               soft_wr_slot,
    input logic                                               soft_gain_valid,
    input logic           [     NUM_DEV-1:0][         PM_W:0] soft_deviation,
    input logic           [      GAIN_W-1:0]                  soft_gain,
    input logic           [GAIN_SHIFT_W-1:0]                  soft_gain_shift,
    input logic                                               soft_scale_valid,
    input logic           [     NUM_DEV-1:0][GAIN_W+PM_W+1:0] soft_sum,
    input logic           [GAIN_SHIFT_W-1:0]                  soft_sum_shift,
    input logic                                               soft_symbol_valid,
    input logic           [    SYMBOL_W-1:0]                  soft_symbol
);

  localparam int SLOT_ROWS = slot_rows(W, A);
  localparam int SCALE_DELAY = 3;

  // Rows written since the slot was last emptied
  logic [1:0][SLOT_ROWS-1:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (bwd_release && bwd_release_slot == 1'(slot)) begin
          written[slot] <= '0;
        end
      end
      if (in_engine_wr_en) begin
        written[in_engine_wr_slot][in_engine_wr_row] <= 1'b1;
      end
    end
  end

  // Slot ownership
  assert property (@(posedge clk) disable iff (!rst_n)
      in_engine_wr_en |-> in_engine_wr_row < ROW_W'(SLOT_ROWS))
  else $error("sample row %0d outside the slot", in_engine_wr_row);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_engine_wr_en |-> !slot_bwd_started[in_engine_wr_slot])
  else $error("sample slot %0d written while its backward pass reads it", in_engine_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_engine_wr_en |-> !slot_closed[in_engine_wr_slot])
  else $error("sample slot %0d written after its window closed", in_engine_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_engine_close |-> !slot_closed[in_engine_close_slot])
  else $error("sample slot %0d closed again before its release", in_engine_close_slot);

  // Reads of written rows only
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_rd_en |-> written[fwd_rd_slot][fwd_rd_row])
  else
    $error("forward pass read row %0d of slot %0d before it was written", fwd_rd_row, fwd_rd_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_rd_en |-> written[bwd_rd_slot][bwd_rd_row])
  else
    $error("backward pass read row %0d of slot %0d before it was written", bwd_rd_row, bwd_rd_slot);

  // Alpha buffers
  // Windows are numbered by slot, so the forward and backward passes on one
  // buffer can be told apart. The backward pass of a window may start while
  // the last alpha writes of its own forward pass are in flight.
  logic [1:0] alpha_reading;
  logic [1:0][7:0] fwd_window;
  logic [1:0][7:0] bwd_window;
  logic [1:0][W/BITS_PER_SYMBOL-1:0] alpha_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_reading <= '0;
      fwd_window <= '0;
      bwd_window <= '0;
      alpha_written <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (bwd_start && bwd_start_slot == 1'(slot)) begin
          alpha_reading[slot] <= 1'b1;
          bwd_window[slot] <= bwd_window[slot] + 1'b1;
        end else if (bwd_alpha_done && bwd_alpha_rd_slot == 1'(slot)) begin
          alpha_reading[slot] <= 1'b0;
        end
        if (fwd_start && fwd_start_slot == 1'(slot)) begin
          fwd_window[slot] <= fwd_window[slot] + 1'b1;
          alpha_written[slot] <= '0;
        end else if (fwd_alpha_wr_en && fwd_alpha_wr_slot == 1'(slot)) begin
          alpha_written[slot][fwd_alpha_wr_addr] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_alpha_wr_en && alpha_reading[fwd_alpha_wr_slot] |->
      fwd_window[fwd_alpha_wr_slot] == bwd_window[fwd_alpha_wr_slot])
  else
    $error(
        "alpha buffer %0d written while the backward pass of another window reads it",
        fwd_alpha_wr_slot
    );

  assert property (@(posedge clk) disable iff (!rst_n) fwd_start |-> !alpha_reading[fwd_start_slot])
  else $error("forward pass started on alpha buffer %0d while it is read", fwd_start_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_alpha_rd_en |-> alpha_written[bwd_alpha_rd_slot][bwd_alpha_rd_addr])
  else
    $error(
        "alpha %0d of buffer %0d read before it was written", bwd_alpha_rd_addr, bwd_alpha_rd_slot
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_alpha_wr_en && bwd_alpha_rd_en |-> fwd_alpha_wr_slot != bwd_alpha_rd_slot)
  else $error("alpha buffer %0d read and written in one cycle", fwd_alpha_wr_slot);

  // Output slots
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_wr_en |-> !engine_out_ready[soft_wr_slot])
  else $error("output slot %0d written while ready for the merge", soft_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_engine_rd_en |-> engine_out_ready[out_engine_rd_slot])
  else $error("output slot %0d read while not ready", out_engine_rd_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_engine_rd_done |-> engine_out_ready[out_engine_rd_slot])
  else $error("output slot %0d freed while not ready", out_engine_rd_slot);

  // One release for every window
  logic [1:0] opened;
  logic [1:0] awaiting_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= '0;
      awaiting_release <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (in_engine_open && in_engine_open_slot == 1'(slot)) begin
          opened[slot] <= 1'b1;
        end else if (engine_in_release[slot]) begin
          opened[slot] <= 1'b0;
        end
        if (bwd_start && bwd_start_slot == 1'(slot)) begin
          awaiting_release[slot] <= 1'b1;
        end else if (engine_in_release[slot]) begin
          awaiting_release[slot] <= 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : gen_release
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_in_release[slot] |-> opened[slot] && awaiting_release[slot])
    else $error("release of slot %0d without a finished backward pass", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        in_engine_open && in_engine_open_slot == 1'(slot) |-> !opened[slot] || engine_in_release[slot])
    else $error("slot %0d opened twice without a release", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        bwd_start && bwd_start_slot == 1'(slot) |-> !awaiting_release[slot])
    else $error("backward pass started on slot %0d before its last release", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        engine_in_release[slot] |=> !engine_in_release[slot])
    else $error("release of slot %0d held for more than one cycle", slot);
  end

  // Reliabilities
  // Each reliability is min(63, (GAIN * d + r) >> GAIN_SHIFT), recomputed
  // from the deviation stage and compared three stages later.
  logic [SCALE_DELAY:0][NUM_DEV-1:0][REL_W-1:0] expected_reliability;
  logic [SCALE_DELAY:0] expected_valid;

  always_comb begin
    for (int eta = 0; eta < NUM_DEV; eta++) begin
      longint unsigned scaled;
      scaled = longint'(soft_gain) * longint'(soft_deviation[eta]);
      if (soft_gain_shift != '0) begin
        scaled += longint'(1) << (soft_gain_shift - 1);
      end
      scaled = scaled >> soft_gain_shift;
      expected_reliability[0][eta] = (scaled > REL_MAX) ? REL_W'(REL_MAX) : REL_W'(scaled);
    end
    expected_valid[0] = soft_gain_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid[SCALE_DELAY:1] <= '0;
    end else begin
      expected_valid[SCALE_DELAY:1] <= expected_valid[SCALE_DELAY-1:0];
    end
  end

  always_ff @(posedge clk) begin
    expected_reliability[SCALE_DELAY:1] <= expected_reliability[SCALE_DELAY-1:0];
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      soft_symbol_valid == expected_valid[SCALE_DELAY])
  else $error("reliability pipeline out of step");

  assert property (@(posedge clk) disable iff (!rst_n)
      soft_symbol_valid |-> soft_symbol[SYMBOL_W-1:4] == expected_reliability[SCALE_DELAY])
  else
    $error(
        "reliabilities %h, the rule gives %h",
        soft_symbol[SYMBOL_W-1:4],
        expected_reliability[SCALE_DELAY]
    );

  // At the saturation the unsaturated value must reach 63
  // The scaled values are module-level arrays indexed by eta. Verilator
  // resolves $past of a signal declared inside a generate block to the
  // signal of the first block, which compared every reliability with R(1).
  logic [NUM_DEV-1:0][GAIN_W+PM_W+1:0] unsaturated;
  logic [NUM_DEV-1:0][REL_W-1:0] saturated;

  always_comb begin
    for (int eta = 0; eta < NUM_DEV; eta++) begin
      unsaturated[eta] = soft_sum[eta] >> soft_sum_shift;
      saturated[eta]   = (unsaturated[eta] > REL_MAX) ? REL_W'(REL_MAX) : REL_W'(unsaturated[eta]);
    end
  end

  for (genvar eta = 0; eta < NUM_DEV; eta++) begin : gen_saturation
    assert property (@(posedge clk) disable iff (!rst_n)
        soft_scale_valid |=> soft_symbol[4+REL_W*eta+:REL_W] == $past(
        saturated[eta]
    ))
    else $error("reliability %0d is not the saturated scaled value", eta + 1);

    assert property (@(posedge clk) disable iff (!rst_n)
        soft_scale_valid && saturated[eta] == REL_W'(REL_MAX) |-> unsaturated[eta] >= REL_MAX)
    else $error("reliability %0d saturated below 63", eta + 1);

    c_reliability_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) soft_scale_valid && unsaturated[eta] > REL_MAX);
  end

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n) fwd_active && !fwd_issue);

  cover property (@(posedge clk) disable iff (!rst_n)
      !bwd_active && slot_fwd_done[bwd_slot] && slot_closed[bwd_slot] &&
      !slot_bwd_started[bwd_slot] && out_busy[bwd_slot]);

  cover property (@(posedge clk) disable iff (!rst_n)
      in_engine_close && in_engine_close_info.core_beats == BEATS_W'(1));

  cover property (@(posedge clk) disable iff (!rst_n)
      in_engine_close && !in_engine_close_info.last &&
      in_engine_close_info.post_samples < POST_W'(A));

  // The slicer takes a slot again at the earliest in the cycle after its
  // release pulse, never in the cycle of the pulse
  cover property (@(posedge clk) disable iff (!rst_n)
      engine_in_release[1] ##1 (in_engine_open && in_engine_open_slot == 1'b1));

endmodule
