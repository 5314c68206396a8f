// Input stream rule for the proofs that drive brd_det_in: a beat is held
// with its data, tlast and tuser until it is taken
module brd_formal_det_source
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 started,
    input  logic                                 s_axis_tvalid,
    input  logic                                 s_axis_tready,
    input  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] s_axis_tdata,
    input  logic                                 s_axis_tlast,
    input  logic [                    TAG_W-1:0] s_axis_tuser,
    output logic                                 s_held_q
);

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

endmodule
