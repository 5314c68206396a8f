// One stage of the barrel rotator between lane banks and lanes
module brd_mem_rotate
  import brd_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter int SHIFT_LSB = 0,
    parameter int SHIFT_W = 1,
    parameter bit DOWN = 1'b0
) (
    input  logic [SHIFT_W-1:0]            shift,
    input  logic [      P-1:0][WIDTH-1:0] data_in,
    output logic [      P-1:0][WIDTH-1:0] data_out
);

  localparam int STEPS = 2 ** SHIFT_W;

  if (SHIFT_W < 1 || SHIFT_LSB + SHIFT_W > LANE_W) begin : gen_bad_shift
    $error(
        "brd_mem_rotate: shift bits %0d to %0d outside the lane index",
        SHIFT_LSB,
        SHIFT_LSB + SHIFT_W - 1
    );
  end

  logic [STEPS-1:0] step_hot;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      step_hot[step] = (shift == SHIFT_W'(step));
    end
  end

  // Output k takes input k + amount (or k - amount when DOWN), amount being
  // shift * 2**SHIFT_LSB. A one-hot AND-OR keeps two shift bits to one 4:1
  // mux level on the wide words.
  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      data_out[lane] = '0;
      for (int step = 0; step < STEPS; step++) begin
        if (DOWN) begin
          data_out[lane] |= data_in[(lane-(step<<SHIFT_LSB))&(P-1)] & {WIDTH{step_hot[step]}};
        end else begin
          data_out[lane] |= data_in[(lane+(step<<SHIFT_LSB))&(P-1)] & {WIDTH{step_hot[step]}};
        end
      end
    end
  end

endmodule
