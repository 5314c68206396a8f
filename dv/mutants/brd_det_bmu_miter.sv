// brd_det_bmu against a mutated copy, for the equivalence proof of a mutant
module brd_det_bmu_miter
  import brd_det_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_bank,
    input logic            [2:0][7:0] in_samples,
    input brd_det_params_t            params_0,
    input brd_det_params_t            params_1
);

  brd_det_params_t params[2];
  logic original_valid;
  logic mutant_valid;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] original_bm;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] mutant_bm;
  logic started = 1'b0;

  assign params[0] = params_0;
  assign params[1] = params_1;

  brd_det_bmu #(
      .SAMPLE_W(8)
  ) u_original (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_bank   (in_bank),
      .in_samples(in_samples),
      .params    (params),
      .out_valid (original_valid),
      .out_bm    (original_bm)
  );

  brd_det_bmu_mutant #(
      .SAMPLE_W(8)
  ) u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_bank   (in_bank),
      .in_samples(in_samples),
      .params    (params),
      .out_valid (mutant_valid),
      .out_bm    (mutant_bm)
  );

  // Both copies leave reset together. The metrics are compared only under
  // out_valid, because the recursions read them only then.
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) begin
      assert (original_valid == mutant_valid);
      if (original_valid) assert (original_bm == mutant_bm);
    end
  end

endmodule
