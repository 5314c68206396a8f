// Sample slot proof of brd_det_in with free slot releases by the engines
module brd_formal_det_slots
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic                                       clk,
    input logic                                       s_axis_tvalid,
    input logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0]       s_axis_tdata,
    input logic                                       s_axis_tlast,
    input logic [                    TAG_W-1:0]       s_axis_tuser,
    input logic                                       regs_in_active_bank,
    input logic [                        E-1:0][1:0] engine_in_release
);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic s_axis_tready;
  logic in_regs_open;
  logic in_regs_open_bank;
  logic in_regs_sector_done;
  logic in_regs_length_error;
  logic in_regs_busy;
  logic [E-1:0] in_engine_wr_en;
  logic [E-1:0] in_engine_wr_slot;
  logic [E-1:0][ROW_W-1:0] in_engine_wr_row;
  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] in_engine_wr_data;
  logic [E-1:0] in_engine_open;
  logic [E-1:0] in_engine_open_slot;
  brd_det_open_t in_engine_open_info;
  logic [E-1:0] in_engine_close;
  logic [E-1:0] in_engine_close_slot;
  brd_det_close_t [E-1:0] in_engine_close_info;

  brd_det_in #(
      .SAMPLE_W(SAMPLE_W),
      .W       (W),
      .A       (A),
      .E       (E),
      .N_BITS  (N_BITS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tlast        (s_axis_tlast),
      .s_axis_tuser        (s_axis_tuser),
      .regs_in_active_bank (regs_in_active_bank),
      .in_regs_open        (in_regs_open),
      .in_regs_open_bank   (in_regs_open_bank),
      .in_regs_sector_done (in_regs_sector_done),
      .in_regs_length_error(in_regs_length_error),
      .in_regs_busy        (in_regs_busy),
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
      .engine_in_release   (engine_in_release)
  );

  // Input held until taken
  logic s_held_q;
  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] s_data_q;
  logic s_last_q;
  logic [TAG_W-1:0] s_user_q;

  always_ff @(posedge clk) begin
    s_held_q <= s_axis_tvalid && !s_axis_tready;
    s_data_q <= s_axis_tdata;
    s_last_q <= s_axis_tlast;
    s_user_q <= s_axis_tuser;
  end

  always_comb begin
    if (started && s_held_q) begin
      m_input_held :
      assume (s_axis_tvalid && s_axis_tdata == s_data_q && s_axis_tlast == s_last_q &&
              s_axis_tuser == s_user_q);
    end
  end

  // A slot is closed from the close of its window to the release by its
  // backward pass. The engine releases a slot only once it has closed, and
  // its passes read it only between its first write and the release: the
  // backward pass only while it is closed.
  logic [E-1:0][1:0] closed_q;
  logic [E-1:0][1:0][1:0] released_q;

  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      always_comb begin
        m_release_closed : assume (!engine_in_release[engine][slot] || closed_q[engine][slot]);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          closed_q[engine][slot] <= 1'b0;
          released_q[engine][slot] <= '0;
        end else begin
          if (in_engine_close[engine] && in_engine_close_slot[engine] == 1'(slot)) begin
            closed_q[engine][slot] <= 1'b1;
          end else if (engine_in_release[engine][slot]) begin
            closed_q[engine][slot] <= 1'b0;
          end
          released_q[engine][slot] <= {released_q[engine][slot][0], engine_in_release[engine][slot]};
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_no_write_when_closed :
        assert (!in_engine_wr_en[engine] || !closed_q[engine][in_engine_wr_slot[engine]]);
        a_no_close_when_closed :
        assert (!in_engine_close[engine] || !closed_q[engine][in_engine_close_slot[engine]]);
        c_write_beside_closed :
        cover (in_engine_wr_en[engine] && closed_q[engine][!in_engine_wr_slot[engine]]);
        c_write_after_release :
        cover (in_engine_wr_en[engine] && released_q[engine][in_engine_wr_slot[engine]] != '0);
      end
    end
  end

endmodule
