// One detector engine. The slicer writes the samples of its windows into two
// sample slots. The forward unit follows the write pointer of one slot while
// the backward unit works on the window in the other, so an engine takes
// W + A cycles a window. Alpha goes through a ping-pong store, and the soft
// output fills one of two output slots that the merge reads in order. Sample
// slot, alpha buffer and output slot of a window share one index.
module brd_det_engine
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_engine_wr_en,
    input  logic                                            in_engine_wr_slot,
    input  logic            [                    ROW_W-1:0] in_engine_wr_row,
    input  logic            [SAMPLES_PER_BEAT*SAMPLE_W-1:0] in_engine_wr_data,
    input  logic                                            in_engine_open,
    input  logic                                            in_engine_open_slot,
    input  brd_det_open_t                                   in_engine_open_info,
    input  logic                                            in_engine_close,
    input  logic                                            in_engine_close_slot,
    input  brd_det_close_t                                  in_engine_close_info,
    output logic            [                          1:0] engine_in_release,
    input  brd_det_params_t                                 regs_engine_params  [2],
    output logic            [                          1:0] engine_out_ready,
    output brd_det_window_t [                          1:0] engine_out_window,
    input  logic                                            out_engine_rd_en,
    input  logic                                            out_engine_rd_slot,
    // A window has fewer beats than the beat field can count
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [                  BEATS_W-1:0] out_engine_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [                   PAIR_W-1:0] engine_out_rd_data,
    input  logic                                            out_engine_rd_done
);

  localparam int SYMBOL_INDEX_W = $clog2(W / BITS_PER_SYMBOL);
  localparam int BEAT_INDEX_W = $clog2(W / SAMPLES_PER_BEAT);
  localparam int ALPHA_W = NUM_STATES * PM_W;

  typedef logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] row_t;

  // Unit events
  logic fwd_start;
  logic fwd_start_slot;
  logic fwd_finish;
  logic fwd_finish_slot;
  logic [1:0] fwd_tail;
  logic bwd_start;
  logic bwd_start_slot;
  logic bwd_release;
  logic bwd_release_slot;
  logic bwd_alpha_done;
  logic bwd_alpha_rd_slot;
  logic soft_done;
  logic soft_done_slot;

  // Window status by slot
  logic [1:0] slot_open_q;
  logic [1:0] slot_closed_q;
  logic [1:0] slot_fwd_started_q;
  logic [1:0] slot_fwd_done_q;
  logic [1:0] slot_bwd_started_q;
  logic [1:0] alpha_busy_q;
  logic [1:0] out_busy_q;
  brd_det_open_t [1:0] slot_info_q;
  brd_det_close_t [1:0] slot_close_q;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_status
    logic open_here;
    logic close_here;
    logic bwd_release_here;

    assign open_here = in_engine_open && in_engine_open_slot == 1'(slot);
    assign close_here = in_engine_close && in_engine_close_slot == 1'(slot);
    assign bwd_release_here = bwd_release && bwd_release_slot == 1'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_open_q[slot]        <= 1'b0;
        slot_closed_q[slot]      <= 1'b0;
        slot_fwd_started_q[slot] <= 1'b0;
        slot_fwd_done_q[slot]    <= 1'b0;
        slot_bwd_started_q[slot] <= 1'b0;
        alpha_busy_q[slot]       <= 1'b0;
        out_busy_q[slot]         <= 1'b0;
        engine_out_ready[slot]   <= 1'b0;
        engine_in_release[slot]  <= 1'b0;
        slot_info_q[slot]        <= '0;
        slot_close_q[slot]       <= '0;
        engine_out_window[slot]  <= '0;
      end else begin
        engine_in_release[slot] <= bwd_release_here;

        // Window open and close, each winning over the release of the slot
        if (open_here) begin
          slot_open_q[slot] <= 1'b1;
          slot_info_q[slot] <= in_engine_open_info;
        end else if (bwd_release_here) begin
          slot_open_q[slot] <= 1'b0;
        end
        if (close_here) begin
          slot_closed_q[slot] <= 1'b1;
          slot_close_q[slot]  <= in_engine_close_info;
        end else if (bwd_release_here) begin
          slot_closed_q[slot] <= 1'b0;
        end

        // Passes
        if (fwd_start && fwd_start_slot == 1'(slot)) begin
          slot_fwd_started_q[slot] <= 1'b1;
        end else if (bwd_release_here) begin
          slot_fwd_started_q[slot] <= 1'b0;
        end
        if (fwd_finish && fwd_finish_slot == 1'(slot)) begin
          slot_fwd_done_q[slot] <= 1'b1;
        end else if (bwd_release_here) begin
          slot_fwd_done_q[slot] <= 1'b0;
        end
        if (bwd_start && bwd_start_slot == 1'(slot)) begin
          slot_bwd_started_q[slot] <= 1'b1;
        end else if (bwd_release_here) begin
          slot_bwd_started_q[slot] <= 1'b0;
        end

        // Alpha buffer, from the forward start to the last alpha read
        if (fwd_start && fwd_start_slot == 1'(slot)) begin
          alpha_busy_q[slot] <= 1'b1;
        end else if (bwd_alpha_done && bwd_alpha_rd_slot == 1'(slot)) begin
          alpha_busy_q[slot] <= 1'b0;
        end

        // Output slot, from the backward start until the merge is done
        if (bwd_start && bwd_start_slot == 1'(slot)) begin
          out_busy_q[slot] <= 1'b1;
          engine_out_window[slot] <= '{
              tag: slot_info_q[slot].tag,
              beats: slot_close_q[slot].core_beats,
              last: slot_close_q[slot].last,
              tlast: slot_close_q[slot].tlast,
              bank: slot_info_q[slot].bank
          };
        end else if (out_engine_rd_done && out_engine_rd_slot == 1'(slot)) begin
          out_busy_q[slot] <= 1'b0;
        end
        if (soft_done && soft_done_slot == 1'(slot)) begin
          engine_out_ready[slot] <= 1'b1;
        end else if (out_engine_rd_done && out_engine_rd_slot == 1'(slot)) begin
          engine_out_ready[slot] <= 1'b0;
        end
      end
    end
  end

  // Sample slots
  logic fwd_rd_en;
  logic fwd_rd_slot;
  logic [ROW_W-1:0] fwd_rd_row;
  row_t fwd_rd_data;
  logic [SAMPLE_W-1:0] fwd_rd_next;
  logic bwd_rd_en;
  logic bwd_rd_slot;
  logic [ROW_W-1:0] bwd_rd_row;
  row_t bwd_rd_data;
  logic [1:0] slot_clear;
  logic [1:0][ROW_W:0] slot_written_rows;

  assign slot_clear = {bwd_release && bwd_release_slot, bwd_release && !bwd_release_slot};

  brd_det_slots #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (in_engine_wr_en),
      .wr_slot     (in_engine_wr_slot),
      .wr_row      (in_engine_wr_row),
      .wr_data     (in_engine_wr_data),
      .clear       (slot_clear),
      .written_rows(slot_written_rows),
      .fwd_rd_en   (fwd_rd_en),
      .fwd_rd_slot (fwd_rd_slot),
      .fwd_rd_row  (fwd_rd_row),
      .fwd_rd_data (fwd_rd_data),
      .fwd_rd_next (fwd_rd_next),
      .bwd_rd_en   (bwd_rd_en),
      .bwd_rd_slot (bwd_rd_slot),
      .bwd_rd_row  (bwd_rd_row),
      .bwd_rd_data (bwd_rd_data)
  );

  // Slot fields seen by the units
  logic [1:0] fwd_slot_ready;
  logic [1:0] bwd_slot_ready;
  logic [1:0] slot_first;
  logic [1:0] slot_bank;
  logic [1:0][BEATS_W-1:0] slot_core_beats;
  logic [1:0][POST_W-1:0] slot_post_samples;

  // The backward pass of a closed window may start before its forward pass is
  // done, as soon as the forward unit flags that its last alpha write will
  // come before the first alpha read of the backward pass.
  for (genvar slot = 0; slot < 2; slot++) begin : gen_fields
    assign fwd_slot_ready[slot] = slot_open_q[slot] && !slot_fwd_started_q[slot] &&
        !alpha_busy_q[slot];
    assign bwd_slot_ready[slot] = (slot_fwd_done_q[slot] || fwd_tail[slot]) &&
        slot_closed_q[slot] && !slot_bwd_started_q[slot] && !out_busy_q[slot];
    assign slot_first[slot] = slot_info_q[slot].first;
    assign slot_bank[slot] = slot_info_q[slot].bank;
    assign slot_core_beats[slot] = slot_close_q[slot].core_beats;
    assign slot_post_samples[slot] = slot_close_q[slot].post_samples;
  end

  // Forward unit
  logic fwd_alpha_wr_en;
  logic fwd_alpha_wr_slot;
  logic [SYMBOL_INDEX_W-1:0] fwd_alpha_wr_addr;
  logic [NUM_STATES-1:0][PM_W-1:0] fwd_alpha_wr_data;

  brd_det_fwd #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A)
  ) u_fwd (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_ready       (fwd_slot_ready),
      .slot_first       (slot_first),
      .slot_bank        (slot_bank),
      .slot_closed      (slot_closed_q),
      .slot_core_beats  (slot_core_beats),
      .slot_post_samples(slot_post_samples),
      .slot_written_rows(slot_written_rows),
      .params           (regs_engine_params),
      .start            (fwd_start),
      .start_slot       (fwd_start_slot),
      .finish           (fwd_finish),
      .finish_slot      (fwd_finish_slot),
      .tail             (fwd_tail),
      .rd_en            (fwd_rd_en),
      .rd_slot          (fwd_rd_slot),
      .rd_row           (fwd_rd_row),
      .rd_data          (fwd_rd_data),
      .rd_next          (fwd_rd_next),
      .alpha_wr_en      (fwd_alpha_wr_en),
      .alpha_wr_slot    (fwd_alpha_wr_slot),
      .alpha_wr_addr    (fwd_alpha_wr_addr),
      .alpha_wr_data    (fwd_alpha_wr_data)
  );

  // Backward unit
  logic bwd_alpha_rd_en;
  logic [SYMBOL_INDEX_W-1:0] bwd_alpha_rd_addr;
  logic bwd_soft_valid;
  logic bwd_soft_slot;
  logic bwd_soft_last;
  logic bwd_soft_bank;
  logic [SYMBOL_INDEX_W-1:0] bwd_soft_symbol;
  logic [NUM_STATES-1:0][PM_W-1:0] bwd_soft_beta;

  brd_det_bwd #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A)
  ) u_bwd (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_ready       (bwd_slot_ready),
      .slot_bank        (slot_bank),
      .slot_core_beats  (slot_core_beats),
      .slot_post_samples(slot_post_samples),
      .params           (regs_engine_params),
      .start            (bwd_start),
      .start_slot       (bwd_start_slot),
      .release_valid    (bwd_release),
      .release_slot     (bwd_release_slot),
      .rd_en            (bwd_rd_en),
      .rd_slot          (bwd_rd_slot),
      .rd_row           (bwd_rd_row),
      .rd_data          (bwd_rd_data),
      .alpha_rd_en      (bwd_alpha_rd_en),
      .alpha_rd_slot    (bwd_alpha_rd_slot),
      .alpha_rd_addr    (bwd_alpha_rd_addr),
      .alpha_done       (bwd_alpha_done),
      .soft_valid       (bwd_soft_valid),
      .soft_slot        (bwd_soft_slot),
      .soft_last        (bwd_soft_last),
      .soft_bank        (bwd_soft_bank),
      .soft_symbol      (bwd_soft_symbol),
      .soft_beta        (bwd_soft_beta)
  );

  // Alpha store
  // The forward unit writes one buffer while the backward unit reads the
  // other, which alpha_busy_q guarantees, so each buffer sees one port.
  logic [1:0][ALPHA_W-1:0] alpha_rd_data;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_alpha
    logic write;
    logic read;

    assign write = fwd_alpha_wr_en && fwd_alpha_wr_slot == 1'(slot);
    assign read  = bwd_alpha_rd_en && bwd_alpha_rd_slot == 1'(slot);

    brd_ram_sp #(
        .DEPTH(W / BITS_PER_SYMBOL),
        .WIDTH(ALPHA_W)
    ) u_alpha (
        .clk  (clk),
        .ce   (write || read),
        .we   (write),
        .addr (write ? fwd_alpha_wr_addr : bwd_alpha_rd_addr),
        .wdata(fwd_alpha_wr_data),
        .rdata(alpha_rd_data[slot])
    );
  end

  // Soft output
  logic soft_wr_en;
  logic soft_wr_slot;
  logic [BEAT_INDEX_W-1:0] soft_wr_beat;
  logic [PAIR_W-1:0] soft_wr_data;

  brd_det_soft #(
      .W(W)
  ) u_soft (
      .clk      (clk),
      .rst_n    (rst_n),
      .params   (regs_engine_params),
      .in_valid (bwd_soft_valid),
      .in_slot  (bwd_soft_slot),
      .in_last  (bwd_soft_last),
      .in_bank  (bwd_soft_bank),
      .in_symbol(bwd_soft_symbol),
      .in_alpha (alpha_rd_data[bwd_soft_slot]),
      .in_beta  (bwd_soft_beta),
      .wr_en    (soft_wr_en),
      .wr_slot  (soft_wr_slot),
      .wr_beat  (soft_wr_beat),
      .wr_data  (soft_wr_data),
      .done     (soft_done),
      .done_slot(soft_done_slot)
  );

  // Output slots
  logic [1:0][PAIR_W-1:0] out_rd_data;
  logic out_rd_slot_q;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_out
    logic write;
    logic read;

    assign write = soft_wr_en && soft_wr_slot == 1'(slot);
    assign read  = out_engine_rd_en && out_engine_rd_slot == 1'(slot);

    brd_ram_sp #(
        .DEPTH(W / SAMPLES_PER_BEAT),
        .WIDTH(PAIR_W)
    ) u_out (
        .clk  (clk),
        .ce   (write || read),
        .we   (write),
        .addr (write ? soft_wr_beat : BEAT_INDEX_W'(out_engine_rd_beat)),
        .wdata(soft_wr_data),
        .rdata(out_rd_data[slot])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd_slot_q <= 1'b0;
    end else if (out_engine_rd_en) begin
      out_rd_slot_q <= out_engine_rd_slot;
    end
  end

  assign engine_out_rd_data = out_rd_data[out_rd_slot_q];

endmodule
