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
    input logic                                     m_axis_tready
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
  // Reference merge. Every slot keeps the windows it was filled with until
  // their last beat has left, at most two at a time, and a pointer walks the
  // windows in order over the stream.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [BEATS_W-1:0] beats;
    logic tlast;
  } expected_t;

  expected_t [E-1:0][1:0][1:0] kept_q;
  logic [E-1:0][1:0][1:0] kept_valid_q;
  logic [ENGINE_W-1:0] next_engine_q;
  logic next_slot_q;
  logic [BEATS_W-1:0] next_beat_q;
  expected_t expected;
  logic expected_valid;
  logic expected_end;

  assign expected = kept_q[next_engine_q][next_slot_q][0];
  assign expected_valid = kept_valid_q[next_engine_q][next_slot_q][0];
  assign expected_end = next_beat_q + 1'b1 == expected.beats;

  for (genvar engine = 0; engine < E; engine++) begin : gen_kept
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      logic leave;
      expected_t filled;

      assign leave = pop && expected_end && next_engine_q == ENGINE_W'(engine) &&
          next_slot_q == 1'(slot);
      assign filled = '{
              tag: slot_window[engine][slot].tag,
              beats: slot_window[engine][slot].beats,
              tlast: slot_window[engine][slot].last && slot_window[engine][slot].tlast
          };

      expected_t [1:0] kept_next;
      logic [1:0] valid_next;

      always_comb begin
        kept_next  = kept_q[engine][slot];
        valid_next = kept_valid_q[engine][slot];
        if (leave) begin
          kept_next[0]  = kept_next[1];
          valid_next[0] = valid_next[1];
          valid_next[1] = 1'b0;
        end
        if (slot_fill[engine][slot]) begin
          kept_next[valid_next[0]]  = filled;
          valid_next[valid_next[0]] = 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        kept_q[engine][slot] <= kept_next;
        kept_valid_q[engine][slot] <= rst_n ? valid_next : '0;
      end

      always_comb begin
        if (rst_n) begin
          a_kept_fits :
          assert (!slot_fill[engine][slot] || !kept_valid_q[engine][slot][1] || leave);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_engine_q <= '0;
      next_slot_q   <= 1'b0;
      next_beat_q   <= '0;
    end else if (pop) begin
      next_beat_q <= expected_end ? '0 : next_beat_q + 1'b1;
      if (expected_end) begin
        next_engine_q <= (next_engine_q == ENGINE_W'(E - 1)) ? '0 : next_engine_q + 1'b1;
        next_slot_q   <= next_slot_q ^ (next_engine_q == ENGINE_W'(E - 1));
      end
    end
  end

  // Every beat on the stream is the next beat of the next window, with its
  // tag, and tlast only on the last beat of a window that ended its sector
  // on tlast
  always_comb begin
    if (rst_n) begin
      a_beat_in_order :
      assert (!pop || (expected_valid && m_axis_tuser == expected.tag &&
                       m_axis_tlast == (expected_end && expected.tlast)));
      c_window_of_one_beat : cover (pop && expected_end && expected.beats == 1 && expected.tlast);
      c_window_of_full_beats :
      cover (pop && expected_end && expected.beats == BEATS_W'(CORE_BEATS) && !expected.tlast);
      c_held_window_refilled :
      cover (pop && kept_valid_q[next_engine_q][next_slot_q][1]);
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
