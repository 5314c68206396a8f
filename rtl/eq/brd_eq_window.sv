// Samples of a beat behind the last HISTORY samples of its read, with an
// empty history at the read's first beat
module brd_eq_window #(
    parameter int SAMPLE_W = 10,
    parameter int HISTORY = 9,
    parameter int SAMPLES = 8,
    localparam int WINDOW = HISTORY + SAMPLES
) (
    input  logic                               clk,
    input  logic                               in_valid,
    input  logic                               in_first,
    input  logic [SAMPLES-1:0][SAMPLE_W-1:0]   in_samples,
    output logic [ WINDOW-1:0][SAMPLE_W-1:0]   window
);

  logic [HISTORY-1:0][SAMPLE_W-1:0] history_q;

  always_comb begin
    for (int index = 0; index < HISTORY; index++) begin
      window[index] = in_first ? '0 : history_q[index];
    end
    for (int sample = 0; sample < SAMPLES; sample++) begin
      window[HISTORY+sample] = in_samples[sample];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      history_q <= window[WINDOW-1-:HISTORY];
    end
  end

endmodule
