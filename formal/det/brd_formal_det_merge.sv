// Window order and handshake proofs of brd_det_out with free engine output
// slots
module brd_formal_det_merge
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic                                     clk,
    input logic            [E-1:0][           1:0] slot_fill,
    input brd_det_window_t [E-1:0][           1:0] slot_window,
    input logic            [E-1:0][    PAIR_W-1:0] engine_out_rd_data,
    input logic                                     m_axis_tready,
    input logic                                     watch_pick
);

  localparam int CORE_BEATS = W / SAMPLES_PER_BEAT;
  localparam int ENGINE_W = (E > 1) ? $clog2(E) : 1;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic [E-1:0][1:0] engine_out_ready;
  brd_det_window_t [E-1:0][1:0] engine_out_window;
  logic [E-1:0] out_engine_rd_en;
  logic out_engine_rd_slot;
  logic [BEATS_W-1:0] out_engine_rd_beat;
  logic [E-1:0] out_engine_rd_done;
  logic out_regs_window_done;
  logic out_regs_window_bank;
  logic m_axis_tvalid;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TAG_W-1:0] m_axis_tuser;

  brd_det_out #(
      .E(E)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .engine_out_ready    (engine_out_ready),
      .engine_out_window   (engine_out_window),
      .out_engine_rd_en    (out_engine_rd_en),
      .out_engine_rd_slot  (out_engine_rd_slot),
      .out_engine_rd_beat  (out_engine_rd_beat),
      .engine_out_rd_data  (engine_out_rd_data),
      .out_engine_rd_done  (out_engine_rd_done),
      .out_regs_window_done(out_regs_window_done),
      .out_regs_window_bank(out_regs_window_bank),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tuser        (m_axis_tuser)
  );

  // Engine output slots. A slot is filled with a window of 1 to W/8 beats,
  // whose record holds until the merge has read its last beat, and is free
  // again from the next cycle. Windows go to the slots in turn, so the slots
  // fill in any order but each with its own windows in order.
  logic pop;

  assign pop = m_axis_tvalid && m_axis_tready;

  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      logic done;

      assign done = out_engine_rd_done[engine] && out_engine_rd_slot == 1'(slot);

      always_comb begin
        m_fill_free : assume (!slot_fill[engine][slot] || !engine_out_ready[engine][slot]);
        m_beats :
        assume (slot_window[engine][slot].beats != '0 &&
                slot_window[engine][slot].beats <= BEATS_W'(CORE_BEATS));
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          engine_out_ready[engine][slot] <= 1'b0;
        end else if (slot_fill[engine][slot]) begin
          engine_out_ready[engine][slot] <= 1'b1;
        end else if (done) begin
          engine_out_ready[engine][slot] <= 1'b0;
        end
        if (slot_fill[engine][slot]) begin
          engine_out_window[engine][slot] <= slot_window[engine][slot];
        end
      end
    end
  end

`ifndef BRD_FORMAL_DET_HANDSHAKE
  // Reference read order: window after window, each from beat 0 to its
  // last, in engine g mod E and slot (g div E) mod 2
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic tlast;
    logic window_end;
  } expected_t;

  logic [ENGINE_W-1:0] ref_engine_q;
  logic ref_slot_q;
  logic [BEATS_W-1:0] ref_beat_q;
  brd_det_window_t ref_window;
  logic ref_last;
  logic read;
  expected_t read_expected;
  expected_t flight_expected_q;

  assign ref_window = engine_out_window[ref_engine_q][ref_slot_q];
  assign ref_last = ref_beat_q + 1'b1 == ref_window.beats;
  assign read = |out_engine_rd_en;
  assign read_expected = '{
          tag: ref_window.tag,
          tlast: ref_last && ref_window.last && ref_window.tlast,
          window_end: ref_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_engine_q <= '0;
      ref_slot_q   <= 1'b0;
      ref_beat_q   <= '0;
    end else if (read) begin
      ref_beat_q <= ref_last ? '0 : ref_beat_q + 1'b1;
      if (ref_last) begin
        ref_engine_q <= (ref_engine_q == ENGINE_W'(E - 1)) ? '0 : ref_engine_q + 1'b1;
        ref_slot_q   <= ref_slot_q ^ (ref_engine_q == ENGINE_W'(E - 1));
      end
    end
    if (read) begin
      flight_expected_q <= read_expected;
    end
  end

  // Watched beat, picked by a free input as it enters the queue, and the
  // number of beats queued ahead of it
  logic watch_taken_q;
  logic watch_pending_q;
  expected_t watch_expected_q;
  logic [2:0] watch_ahead_q;
  logic watch_pop;

  assign watch_pop = pop && watch_pending_q && watch_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_taken_q   <= 1'b0;
      watch_pending_q <= 1'b0;
    end else begin
      if (u_out.flight_valid && watch_pick && !watch_taken_q) begin
        watch_taken_q    <= 1'b1;
        watch_pending_q  <= 1'b1;
        watch_expected_q <= flight_expected_q;
        watch_ahead_q    <= u_out.push_index;
      end else if (watch_pending_q && pop) begin
        if (watch_ahead_q == '0) begin
          watch_pending_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
      end
    end
  end

  logic [2:0] queue_index;
  logic [TAG_W-1:0] watch_queue_tag;
  logic watch_queue_tlast;
  logic watch_queue_end;

  assign queue_index = (watch_ahead_q < 3'd4) ? watch_ahead_q : 3'd0;
  assign watch_queue_tag = u_out.queue_info[queue_index[1:0]].tag;
  assign watch_queue_tlast = u_out.queue_info[queue_index[1:0]].tlast;
  assign watch_queue_end = u_out.queue_info[queue_index[1:0]].window_end;

  always_comb begin
    if (rst_n) begin
      // Reads in window order, only of ready windows, done with the last
      a_read_in_order :
      assert (!read || (out_engine_rd_en == E'(1) << ref_engine_q &&
                        out_engine_rd_slot == ref_slot_q && out_engine_rd_beat == ref_beat_q &&
                        engine_out_ready[ref_engine_q][ref_slot_q] &&
                        out_engine_rd_done == (ref_last ? E'(1) << ref_engine_q : '0)));
      // The watched beat leaves with the tag and tlast of its read
      a_beat_in_order :
      assert (!watch_pop || (m_axis_tuser == watch_expected_q.tag &&
                             m_axis_tlast == watch_expected_q.tlast));
      // Lemmas: the merge's pointer is the reference's, the read in flight
      // carries what was read, and the watched beat waits at its place
      a_pointer :
      assert (u_out.read_engine == ref_engine_q && u_out.read_slot == ref_slot_q &&
              u_out.read_beat == ref_beat_q);
      a_flight :
      assert (!u_out.flight_valid || (u_out.flight_info.tag == flight_expected_q.tag &&
                                      u_out.flight_info.tlast == flight_expected_q.tlast &&
                                      u_out.flight_info.window_end == flight_expected_q.window_end));
      a_counts : assert (int'(u_out.reserved) == int'(u_out.fill) + int'(u_out.flight_valid) && u_out.reserved <= 3'd4);
      a_watch_place :
      assert (!watch_pending_q || (watch_ahead_q < u_out.fill && watch_queue_tag == watch_expected_q.tag &&
                                   watch_queue_tlast == watch_expected_q.tlast &&
                                   watch_queue_end == watch_expected_q.window_end));
      c_window_of_one_beat : cover (watch_pop && watch_expected_q.tlast);
      c_window_of_full_beats :
      cover (read && ref_last && ref_window.beats == BEATS_W'(CORE_BEATS) && !ref_window.tlast);
      c_watched_behind_three : cover (watch_pop && watch_taken_q && u_out.fill == 3'd4);
    end
  end
`else
  // Output held until taken
  logic m_held_q;
  logic [OUT_DATA_W-1:0] m_data_q;
  logic m_last_q;
  logic [TAG_W-1:0] m_user_q;

  always_ff @(posedge clk) begin
    m_held_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    m_data_q <= m_axis_tdata;
    m_last_q <= m_axis_tlast;
    m_user_q <= m_axis_tuser;
  end

  always_comb begin
    if (rst_n && m_held_q) begin
      a_output_held :
      assert (m_axis_tvalid && m_axis_tdata == m_data_q && m_axis_tlast == m_last_q &&
              m_axis_tuser == m_user_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_output_held : cover (m_held_q && pop);
      c_output_full_and_held : cover (m_held_q && !pop && u_out.fill == 3'd4);
    end
  end
`endif

endmodule
