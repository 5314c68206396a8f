// Behavioural model of the ASAP7 fakeram7_64x28 macro
module fakeram7_64x28 (
    output reg  [27:0] rd_out,
    input  wire [ 5:0] addr_in,
    input  wire        we_in,
    input  wire [27:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam int DEPTH = 64;
  localparam int WIDTH = 28;

  `include "brd_fakeram_body.svh"

endmodule
