// Assertions and cover points of brd_det_out: window order, beat counts,
// output slot reads and the output stream
module brd_det_out_checker
  import brd_det_pkg::*;
#(
    parameter int E = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic            [         E-1:0][1:0] engine_out_ready,
    input brd_det_window_t [         E-1:0][1:0] engine_out_window,
    input logic            [         E-1:0]      out_engine_rd_en,
    input logic                                  out_engine_rd_slot,
    input logic            [   BEATS_W-1:0]      out_engine_rd_beat,
    input logic            [         E-1:0]      out_engine_rd_done,
    input logic                                  out_regs_window_done,
    input logic                                  out_regs_window_bank,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic            [OUT_DATA_W-1:0]      m_axis_tdata,
    input logic                                  m_axis_tlast,
    input logic            [     TAG_W-1:0]      m_axis_tuser,
    // Internal state
    input logic            [           2:0]      fill,
    input logic            [           2:0]      reserved,
    input logic                                  flight_valid
);

  localparam int ENGINE_W = (E > 1) ? $clog2(E) : 1;
  localparam int DEPTH = 4;
  localparam int HALF_W = OUT_DATA_W / 2;

  logic fire;
  logic [ENGINE_W-1:0] next_engine;
  logic next_slot;
  logic [BEATS_W-1:0] next_beat;
  brd_det_window_t next_window;
  logic read_any;
  logic read_last;
  logic consumed[E][2];
  brd_det_window_t leaving[$];
  int leaving_beats;

  assign fire = m_axis_tvalid && m_axis_tready;
  assign read_any = out_engine_rd_en != '0;
  assign next_window = engine_out_window[next_engine][next_slot];
  assign read_last = next_beat + 1'b1 == next_window.beats;

  // Output stream
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("output beat changed or withdrawn while held");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdata[HALF_W-1-:2] == '0 && m_axis_tdata[OUT_DATA_W-1-:2] == '0)
  else $error("pad bits of an output beat set");

  assert property (@(posedge clk) disable iff (!rst_n) out_regs_window_done |-> fire)
  else $error("window done without an accepted beat");

  // tvalid may change only at a clock edge, so it never follows tready.
  realtime edge_time;

  always @(posedge clk) edge_time = $realtime;

  always @(m_axis_tvalid) begin
    if (rst_n && $realtime > 0) begin
      assert ($realtime == edge_time)
      else $error("m_axis_tvalid changed between clock edges");
    end
  end

  // Reads in order of g
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_engine <= '0;
      next_slot   <= 1'b0;
      next_beat   <= '0;
    end else if (read_any) begin
      next_beat <= read_last ? '0 : next_beat + 1'b1;
      if (read_last) begin
        next_engine <= (next_engine == ENGINE_W'(E - 1)) ? '0 : next_engine + 1'b1;
        next_slot   <= next_slot ^ (next_engine == ENGINE_W'(E - 1));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_engine_rd_en))
  else $error("reads of two engines in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_any |-> out_engine_rd_en[next_engine] && out_engine_rd_slot == next_slot &&
      out_engine_rd_beat == next_beat)
  else
    $error(
        "read of engine %b slot %0d beat %0d out of order",
        out_engine_rd_en,
        out_engine_rd_slot,
        out_engine_rd_beat
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      read_any |-> engine_out_ready[next_engine][next_slot] && next_window.beats != '0)
  else $error("read of an output slot that holds no window");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_engine_rd_done == (read_any && read_last ? out_engine_rd_en : '0))
  else $error("rd_done not with the last read of a window");

  // A slot read to its end must drop ready before it is read again, so no
  // window is merged twice.
  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          consumed[engine][slot] <= 1'b0;
        end else if (out_engine_rd_done[engine] && out_engine_rd_slot == 1'(slot)) begin
          consumed[engine][slot] <= 1'b1;
        end else if (!engine_out_ready[engine][slot]) begin
          consumed[engine][slot] <= 1'b0;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          out_engine_rd_en[engine] && out_engine_rd_slot == 1'(slot) |->
          !consumed[engine][slot])
      else $error("engine %0d slot %0d read again before it was refilled", engine, slot);

      assert property (@(posedge clk) disable iff (!rst_n)
          engine_out_ready[engine][slot] && !(out_engine_rd_done[engine] &&
          out_engine_rd_slot == 1'(slot)) && !consumed[engine][slot] |=>
          engine_out_ready[engine][slot] && $stable(
          engine_out_window[engine][slot]
      ))
      else $error("engine %0d slot %0d withdrew or changed its window", engine, slot);
    end
  end

  // Beats of each window, as announced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaving.delete();
      leaving_beats <= 0;
    end else begin
      if (read_any && next_beat == '0) begin
        leaving.push_back(next_window);
      end
      if (fire) begin
        if (leaving.size() == 0) begin
          $error("output beat without a window read");
        end else begin
          if (m_axis_tuser != leaving[0].tag) begin
            $error("tuser %h, window tag %h", m_axis_tuser, leaving[0].tag);
          end
          if (out_regs_window_done != (leaving_beats + 1 == int'(leaving[0].beats))) begin
            $error("window done after %0d of %0d beats", leaving_beats + 1, leaving[0].beats);
          end
          if (m_axis_tlast != (out_regs_window_done && leaving[0].last && leaving[0].tlast)) begin
            $error("tlast %b on beat %0d of a window", m_axis_tlast, leaving_beats);
          end
          if (out_regs_window_done && out_regs_window_bank != leaving[0].bank) begin
            $error("window done on bank %b, window bank %b", out_regs_window_bank, leaving[0].bank);
          end
          if (out_regs_window_done) begin
            leaving.pop_front();
            leaving_beats <= 0;
          end else begin
            leaving_beats <= leaving_beats + 1;
          end
        end
      end
    end
  end

  // Queue
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(reserved) == 32'(fill) + 32'(flight_valid) && reserved <= 3'(DEPTH))
  else $error("queue %0d entries, %0d reserved", fill, reserved);

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (fill != '0))
  else $error("tvalid does not follow the queue");

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && fill == 3'(DEPTH));

  cover property (@(posedge clk) disable iff (!rst_n)
      out_engine_rd_done != '0 ##1 read_any && next_beat == '0);

  cover property (@(posedge clk) disable iff (!rst_n) fire && m_axis_tlast ##1 fire);

endmodule
