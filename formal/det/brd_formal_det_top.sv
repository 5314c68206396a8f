// Stream, latency and commit proofs of the whole of brd_det_top. Only control
// reaches the checks, so the tools leave the datapath out, and the stream
// proof also cuts the engines.
module brd_formal_det_top
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic                                 clk,
    input logic                                 s_axis_tvalid,
    input logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] s_axis_tdata,
    input logic                                 s_axis_tlast,
    input logic [                    TAG_W-1:0] s_axis_tuser,
    input logic                                 m_axis_tready,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic [                         11:0] apb_paddr,
    input logic [                         31:0] apb_pwdata,
    input logic [                          3:0] apb_pstrb,
    input logic [                          2:0] apb_pprot,
    input logic                                 watch_pick,
    input logic                                 input_stop
);

  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int COUNT_W = 6;

  // Latency bound with the forward unit still busy for a whole window ahead
  // of the sector's last one, and the longest latency and commit wait that
  // the covers reach within the depths of the proofs
  localparam int LATENCY_BOUND = W + 2 * A + 17 * (W / SAMPLES_PER_BEAT) + 16;
  localparam int LATENCY_REACHED = 69;
  localparam int COMMIT_BOUND = LATENCY_BOUND + 1;
  localparam int COMMIT_REACHED = 66;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Block under proof
  logic s_axis_tready;
  logic m_axis_tvalid;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TAG_W-1:0] m_axis_tuser;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  brd_det_top #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A),
      .E       (E),
      .N_BITS  (N_BITS)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr)
  );

  // Input held until taken
  logic s_held_q;

  brd_formal_det_source u_source (
      .clk          (clk),
      .started      (started),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_held_q     (s_held_q)
  );

  // APB4 access rules
  brd_formal_det_apb u_apb (
      .clk        (clk),
      .started    (started),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready)
  );

`ifdef BRD_FORMAL_DET_LATENCY
  // Input never idle and output never held, as the latency is specified.
  // The registers steer only the parameters and the bank bit, so they are
  // left idle.
  always_comb begin
    m_output_ready : assume (m_axis_tready);
    if (started) begin
      m_input_busy : assume (s_axis_tvalid);
    end
    m_registers_idle : assume (!apb_psel);
  end
`endif

  // Sector framing and beats inside the block
  logic accept;
  logic pop;
  logic sector_end;
  logic sector_open_q;
  logic [COUNT_W-1:0] sector_beat_q;
  logic [COUNT_W-1:0] inside_q;
  logic [TAG_W-1:0] sector_tag_q;
  logic [TAG_W-1:0] beat_tag;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign pop = m_axis_tvalid && m_axis_tready;
  assign sector_end = s_axis_tlast || sector_beat_q == COUNT_W'(SECTOR_BEATS - 1);
  assign beat_tag = sector_open_q ? sector_tag_q : s_axis_tuser;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_open_q <= 1'b0;
      sector_beat_q <= '0;
      inside_q      <= '0;
    end else begin
      if (accept) begin
        sector_tag_q  <= beat_tag;
        sector_open_q <= !sector_end;
        sector_beat_q <= sector_end ? '0 : sector_beat_q + 1'b1;
      end
      inside_q <= inside_q + COUNT_W'(accept) - COUNT_W'(pop);
    end
  end

`ifdef BRD_FORMAL_DET_STREAM
  // The engines are cut, so their outputs are free. We keep them to the rules
  // that det_engine proves: a sample slot is released only once its window
  // has closed and the window before it has left the output slot, an output
  // slot becomes ready only with the record of the window released last,
  // holds it until the merge is done, and is free in the cycle after.
  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      logic open_here;
      logic close_here;
      logic release_here;
      logic ready;
      logic done;
      logic closed_q;
      logic pending_q;
      logic ready_q;
      logic done_q;
      brd_det_window_t record_q;
      brd_det_window_t leaving_q;
      brd_det_window_t window_q;

      assign open_here = u_top.in_engine_open[engine] &&
          u_top.in_engine_open_slot[engine] == 1'(slot);
      assign close_here = u_top.in_engine_close[engine] &&
          u_top.in_engine_close_slot[engine] == 1'(slot);
      assign release_here = u_top.engine_in_release[engine][slot];
      assign ready = u_top.engine_out_ready[engine][slot];
      assign done = u_top.out_engine_rd_done[engine] && u_top.out_engine_rd_slot == 1'(slot);

      always_ff @(posedge clk) begin
        if (!u_top.rst_sync_n) begin
          closed_q  <= 1'b0;
          pending_q <= 1'b0;
          ready_q   <= 1'b0;
          done_q    <= 1'b0;
        end else begin
          if (close_here) begin
            closed_q <= 1'b1;
          end else if (release_here) begin
            closed_q <= 1'b0;
          end
          if (release_here) begin
            pending_q <= 1'b1;
          end else if (ready && !ready_q) begin
            pending_q <= 1'b0;
          end
          ready_q <= ready;
          done_q  <= done;
        end
        if (open_here) begin
          record_q.tag  <= u_top.in_engine_open_info.tag;
          record_q.bank <= u_top.in_engine_open_info.bank;
        end
        if (close_here) begin
          record_q.beats <= u_top.in_engine_close_info[engine].core_beats;
          record_q.last  <= u_top.in_engine_close_info[engine].last;
          record_q.tlast <= u_top.in_engine_close_info[engine].tlast;
        end
        if (release_here) begin
          leaving_q <= record_q;
        end
        window_q <= u_top.engine_out_window[engine][slot];
      end

      always_comb begin
        if (!u_top.rst_sync_n) begin
          m_engine_reset : assume (!release_here && !ready);
        end else begin
          m_release : assume (!release_here || (closed_q && !pending_q && !ready));
          m_ready_record :
          assume (!(ready && !ready_q) ||
                  (pending_q && u_top.engine_out_window[engine][slot] == leaving_q));
          m_ready_held :
          assume (!ready_q || done_q ||
                  (ready && u_top.engine_out_window[engine][slot] == window_q));
          m_ready_freed : assume (!done_q || !ready);
        end
      end
    end
  end

  // Watched beat, picked by a free input as it is accepted, and the number
  // of beats inside the block ahead of it
  logic watch_taken_q;
  logic watch_pending_q;
  logic [TAG_W-1:0] watch_tag_q;
  logic watch_tlast_q;
  logic watch_one_beat_q;
  logic watch_n_bits_q;
  logic [COUNT_W-1:0] watch_ahead_q;
  logic watch_pop;

  assign watch_pop = pop && watch_pending_q && watch_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_taken_q   <= 1'b0;
      watch_pending_q <= 1'b0;
      watch_ahead_q   <= '0;
    end else if (accept && watch_pick && !watch_taken_q) begin
      watch_taken_q    <= 1'b1;
      watch_pending_q  <= 1'b1;
      watch_tag_q      <= beat_tag;
      watch_tlast_q    <= s_axis_tlast;
      watch_one_beat_q <= !sector_open_q && s_axis_tlast;
      watch_n_bits_q   <= sector_end && !s_axis_tlast;
      watch_ahead_q    <= inside_q - COUNT_W'(pop);
    end else if (watch_pending_q && pop) begin
      if (watch_ahead_q == '0) begin
        watch_pending_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_no_extra_beat : assert (!pop || inside_q != '0);
      a_watched_beat :
      assert (!watch_pop || (m_axis_tuser == watch_tag_q && m_axis_tlast == watch_tlast_q));
      c_watched_one_beat : cover (watch_pop && watch_one_beat_q);
      c_watched_early_tlast : cover (watch_pop && watch_tlast_q && !watch_one_beat_q);
      c_watched_n_bits : cover (watch_pop && watch_n_bits_q);
    end
  end
`endif

`ifdef BRD_FORMAL_DET_LATENCY
  // Last beat of a sector, picked by a free input, and the cycles until
  // every beat up to it has left
  logic late_taken_q;
  logic late_pending_q;
  logic [COUNT_W-1:0] late_left_q;
  logic [7:0] late_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_taken_q   <= 1'b0;
      late_pending_q <= 1'b0;
      late_left_q    <= '0;
      late_cycles_q  <= '0;
    end else if (accept && sector_end && watch_pick && !late_taken_q) begin
      late_taken_q   <= 1'b1;
      late_pending_q <= 1'b1;
      late_left_q    <= inside_q + 1'b1 - COUNT_W'(pop);
      late_cycles_q  <= 8'd1;
    end else if (late_pending_q) begin
      late_cycles_q <= late_cycles_q + 1'b1;
      if (pop) begin
        late_left_q    <= late_left_q - 1'b1;
        late_pending_q <= late_left_q != COUNT_W'(1);
      end
    end
  end

  // The cycle count is the latency of a pop in the same cycle
  always_comb begin
    if (rst_n) begin
      a_latency : assert (!late_pending_q || late_cycles_q <= 8'(LATENCY_BOUND));
      c_latency :
      cover (late_pending_q && pop && late_left_q == COUNT_W'(1) &&
                         late_cycles_q == 8'(LATENCY_REACHED));
    end
  end
`endif

`ifdef BRD_FORMAL_DET_COMMIT
  // The input stops for good at a sector boundary, at a cycle picked by a
  // free input, and we count the cycles a commit stays pending after it
  logic stop;
  logic stopped_q;
  logic [7:0] commit_wait_q;

  assign stop = stopped_q || (input_stop && !sector_open_q && !s_held_q);

  // Input never idle until it stops, and output never held
  always_comb begin
    m_output_ready : assume (m_axis_tready);
    if (stop) begin
      m_input_stopped : assume (!s_axis_tvalid);
    end else if (started) begin
      m_input_busy : assume (s_axis_tvalid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q     <= 1'b0;
      commit_wait_q <= '0;
    end else begin
      stopped_q <= stop;
      if (stop && u_top.u_regs.commit_pending && !u_top.u_regs.bank_copy) begin
        commit_wait_q <= commit_wait_q + 1'b1;
      end else begin
        commit_wait_q <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_commit_bound : assert (commit_wait_q <= 8'(COMMIT_BOUND));
      c_commit_bound : cover (commit_wait_q == 8'(COMMIT_REACHED) && u_top.u_regs.bank_copy);
    end
  end
`endif

endmodule
