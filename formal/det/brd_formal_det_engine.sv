// Output slot proof of brd_det_engine with the slicer and the merge as free
// inputs
module brd_formal_det_engine
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic                                 clk,
    input logic                                 in_engine_wr_en,
    input logic                                 in_engine_wr_slot,
    input logic [                    ROW_W-1:0] in_engine_wr_row,
    input logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] in_engine_wr_data,
    input logic                                 in_engine_open,
    input logic                                 in_engine_open_slot,
    input brd_det_open_t                        in_engine_open_info,
    input logic                                 in_engine_close,
    input logic                                 in_engine_close_slot,
    input brd_det_close_t                       in_engine_close_info,
    input brd_det_params_t                      regs_engine_params [2],
    input logic                                 merge_read
);

  localparam int CORE_BEATS = W / SAMPLES_PER_BEAT;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic [1:0] engine_in_release;
  logic [1:0] engine_out_ready;
  brd_det_window_t [1:0] engine_out_window;
  logic out_engine_rd_en;
  logic out_engine_rd_slot;
  logic [BEATS_W-1:0] out_engine_rd_beat;
  logic [PAIR_W-1:0] engine_out_rd_data;
  logic out_engine_rd_done;

  brd_det_engine #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A)
  ) u_engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_engine_wr_en     (in_engine_wr_en),
      .in_engine_wr_slot   (in_engine_wr_slot),
      .in_engine_wr_row    (in_engine_wr_row),
      .in_engine_wr_data   (in_engine_wr_data),
      .in_engine_open      (in_engine_open),
      .in_engine_open_slot (in_engine_open_slot),
      .in_engine_open_info (in_engine_open_info),
      .in_engine_close     (in_engine_close),
      .in_engine_close_slot(in_engine_close_slot),
      .in_engine_close_info(in_engine_close_info),
      .engine_in_release   (engine_in_release),
      .regs_engine_params  (regs_engine_params),
      .engine_out_ready    (engine_out_ready),
      .engine_out_window   (engine_out_window),
      .out_engine_rd_en    (out_engine_rd_en),
      .out_engine_rd_slot  (out_engine_rd_slot),
      .out_engine_rd_beat  (out_engine_rd_beat),
      .engine_out_rd_data  (engine_out_rd_data),
      .out_engine_rd_done  (out_engine_rd_done)
  );

  // Slicer side, as det_windows and det_slots prove it: the windows of the
  // engine open in its two slots in turn, each into a released slot, close
  // once with a legal record and get no write while closed
  logic [1:0] open_q;
  logic [1:0] closed_q;
  logic next_open_slot_q;

  always_comb begin
    m_open_in_turn : assume (!in_engine_open || (in_engine_open_slot == next_open_slot_q &&
                                                 !open_q[in_engine_open_slot]));
    m_close_open :
    assume (!in_engine_close || (open_q[in_engine_close_slot] && !closed_q[in_engine_close_slot]));
    m_close_record :
    assume (!in_engine_close ||
            (in_engine_close_info.core_beats != '0 &&
             in_engine_close_info.core_beats <= BEATS_W'(CORE_BEATS) &&
             (in_engine_close_info.last ? in_engine_close_info.post_samples == '0 :
                  (in_engine_close_info.post_samples == POST_W'(A) &&
                   in_engine_close_info.core_beats == BEATS_W'(CORE_BEATS) &&
                   !in_engine_close_info.tlast))));
    m_no_write_closed : assume (!in_engine_wr_en || !closed_q[in_engine_wr_slot]);
    m_write_row : assume (!in_engine_wr_en || in_engine_wr_row < ROW_W'(slot_rows(W, A)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      closed_q <= '0;
      next_open_slot_q <= 1'b0;
    end else begin
      if (in_engine_open) begin
        next_open_slot_q <= !next_open_slot_q;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (in_engine_open && in_engine_open_slot == 1'(slot)) begin
          open_q[slot] <= 1'b1;
        end else if (engine_in_release[slot]) begin
          open_q[slot] <= 1'b0;
        end
        if (in_engine_close && in_engine_close_slot == 1'(slot)) begin
          closed_q[slot] <= 1'b1;
        end else if (engine_in_release[slot]) begin
          closed_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Merge side: the slots are read in turn, each window beat by beat from
  // beat 0 once it is ready, with the done on its last read
  logic merge_slot_q;
  logic [BEATS_W-1:0] merge_beat_q;
  logic merge_last;

  assign merge_last = merge_beat_q + 1'b1 == engine_out_window[merge_slot_q].beats;
  assign out_engine_rd_en = merge_read && engine_out_ready[merge_slot_q];
  assign out_engine_rd_slot = merge_slot_q;
  assign out_engine_rd_beat = merge_beat_q;
  assign out_engine_rd_done = out_engine_rd_en && merge_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_slot_q <= 1'b0;
      merge_beat_q <= '0;
    end else if (out_engine_rd_en) begin
      merge_beat_q <= merge_last ? '0 : merge_beat_q + 1'b1;
      merge_slot_q <= merge_slot_q ^ merge_last;
    end
  end

  // Record of each window, from its open and close, moved to the output
  // side when its sample slot is released
  brd_det_window_t [1:0] record_q;
  brd_det_window_t [1:0] leaving_q;
  brd_det_window_t [1:0] window_q;
  logic [1:0][BEATS_W-1:0] unread_q;
  logic [1:0] ready_q;
  logic [1:0] done_q;
  logic [1:0] pending_q;
  logic [1:0] read_before_q;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    always_ff @(posedge clk) begin
      if (in_engine_open && in_engine_open_slot == 1'(slot)) begin
        record_q[slot].tag  <= in_engine_open_info.tag;
        record_q[slot].bank <= in_engine_open_info.bank;
      end
      if (in_engine_close && in_engine_close_slot == 1'(slot)) begin
        record_q[slot].beats <= in_engine_close_info.core_beats;
        record_q[slot].last  <= in_engine_close_info.last;
        record_q[slot].tlast <= in_engine_close_info.tlast;
      end
      if (engine_in_release[slot]) begin
        leaving_q[slot] <= record_q[slot];
      end
      window_q[slot] <= engine_out_window[slot];
      done_q[slot] <= out_engine_rd_done && out_engine_rd_slot == 1'(slot);
      if (!rst_n) begin
        unread_q[slot] <= '0;
        ready_q[slot] <= 1'b0;
        pending_q[slot] <= 1'b0;
        read_before_q[slot] <= 1'b0;
      end else begin
        if (engine_in_release[slot]) begin
          pending_q[slot] <= 1'b1;
        end else if (engine_out_ready[slot] && !ready_q[slot]) begin
          pending_q[slot] <= 1'b0;
        end
        if (out_engine_rd_en && out_engine_rd_slot == 1'(slot)) begin
          read_before_q[slot] <= 1'b1;
        end
        ready_q[slot] <= engine_out_ready[slot];
        if (engine_out_ready[slot] && !ready_q[slot]) begin
          unread_q[slot] <= engine_out_window[slot].beats -
              BEATS_W'(out_engine_rd_en && out_engine_rd_slot == 1'(slot));
        end else if (out_engine_rd_en && out_engine_rd_slot == 1'(slot) && unread_q[slot] != '0) begin
          unread_q[slot] <= unread_q[slot] - 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_output_record :
        assert (!(engine_out_ready[slot] && !ready_q[slot]) ||
                engine_out_window[slot] == leaving_q[slot]);
        a_output_slot_unread :
        assert (!(u_engine.soft_wr_en && u_engine.soft_wr_slot == 1'(slot) &&
                  (unread_q[slot] != '0 || engine_out_ready[slot])));
        a_release_closed :
        assert (!engine_in_release[slot] ||
                (closed_q[slot] && !pending_q[slot] && !engine_out_ready[slot]));
        a_ready_after_release :
        assert (!(engine_out_ready[slot] && !ready_q[slot]) || pending_q[slot]);
        a_output_freed : assert (!done_q[slot] || !engine_out_ready[slot]);
        a_output_held :
        assert (!ready_q[slot] || done_q[slot] ||
                (engine_out_ready[slot] && engine_out_window[slot] == window_q[slot]));
        c_output_slot_rewritten :
        cover (u_engine.soft_wr_en && u_engine.soft_wr_slot == 1'(slot) && read_before_q[slot]);
      end
    end
  end

endmodule
