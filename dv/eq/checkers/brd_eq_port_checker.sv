// Stream, reset and read-to-sector rules at the ports of brd_eq_top
module brd_eq_port_checker
  import brd_eq_pkg::*;
#(
    parameter int ADC_W = 7,
    parameter int OUT_W = 8,
    parameter int N_BITS = 36480
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic [8*ADC_W-1:0]   s_axis_tdata,
    input logic                 s_axis_tlast,
    input logic [  TAG_W-1:0]   s_axis_tuser,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic [8*OUT_W-1:0]   m_axis_tdata,
    input logic                 m_axis_tlast,
    input logic [  TAG_W-1:0]   m_axis_tuser,
    input logic                 apb_psel,
    input logic                 apb_penable,
    input logic                 apb_pwrite,
    input logic [       11:0]   apb_paddr,
    input logic [       31:0]   apb_pwdata,
    input logic [        3:0]   apb_pstrb,
    input logic                 apb_pready,
    input logic                 apb_pslverr
);

  localparam logic [31:0] READ_BEATS_RESET = 32'(N_BITS / 8 + READ_BEATS_EXTRA);

  // Reset as the block sees it, through its two-stage synchronizer
  logic [1:0] reset_stage;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_stage <= 2'b00;
    else reset_stage <= {reset_stage[0], 1'b1};
  end

  assign active = reset_stage[1];

  assert property (@(posedge clk) !active |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) !active |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  assert property (@(posedge clk) !active |-> !apb_pready)
  else $error("apb_pready high in reset");

  assert property (@(posedge clk) active |-> apb_pready)
  else $error("apb_pready low outside reset");

  assert property (@(posedge clk) active |-> !$isunknown({s_axis_tready, m_axis_tvalid}))
  else $error("unknown ready or valid");

  // Both streams hold an offered beat until it is taken
  assert property (@(posedge clk) disable iff (!active)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) &&
      $stable(s_axis_tlast) && $stable(s_axis_tuser))
  else $error("input beat changed or withdrawn while offered");

  assert property (@(posedge clk) disable iff (!active)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else $error("output beat changed or withdrawn while held");

  assert property (@(posedge clk) disable iff (!active)
      m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}))
  else $error("unknown bits in a valid output beat");

  // READ_BEATS_MAX as written, so that a read closed by its length is seen.
  // A refused write leaves the register as it was.
  logic [31:0] read_beats_max;
  logic [31:0] merged;
  logic access_write;

  assign access_write = active && apb_psel && apb_penable && apb_pready && apb_pwrite &&
      !apb_pslverr && apb_paddr == REG_READ_BEATS_MAX;

  always_comb begin
    for (int i = 0; i < 4; i++)
      merged[8*i+:8] = apb_pstrb[i] ? apb_pwdata[8*i+:8] : read_beats_max[8*i+:8];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_beats_max <= READ_BEATS_RESET;
    else if (!active) read_beats_max <= READ_BEATS_RESET;
    else if (access_write) read_beats_max <= merged;
  end

  // Reads opened at the input, by tag, and the sectors that answer them
  logic [TAG_W-1:0] open_tags[$];
  int input_beat;
  int read_limit;
  int output_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !active) begin
      open_tags.delete();
      input_beat = 0;
      read_limit = 0;
      output_beats = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (open_tags.size() == 0) begin
          assert (0)
          else $error("output beat with no read to answer");
        end else begin
          assert (m_axis_tuser == open_tags[0])
          else
            $error(
                "output tag 0x%04h, expected 0x%04h of the oldest open read",
                m_axis_tuser,
                open_tags[0]
            );
          output_beats++;
          if (m_axis_tlast) begin
            void'(open_tags.pop_front());
            output_beats = 0;
          end
        end
      end
      if (s_axis_tvalid && s_axis_tready) begin
        if (input_beat == 0) begin
          open_tags.push_back(s_axis_tuser);
          read_limit = int'(read_beats_max[15:0]);
        end
        input_beat++;
        if (s_axis_tlast || input_beat == read_limit) input_beat = 0;
      end
    end
  end

  // The longest sector is N_BITS / 8 beats
  assert property (@(posedge clk) disable iff (!active)
      m_axis_tvalid && m_axis_tready |-> output_beats < N_BITS / 8)
  else $error("output sector longer than N_BITS / 8 beats");

endmodule

bind brd_eq_top brd_eq_port_checker #(
    .ADC_W (ADC_W),
    .OUT_W (OUT_W),
    .N_BITS(N_BITS)
) u_brd_eq_port_checker (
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
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr)
);
