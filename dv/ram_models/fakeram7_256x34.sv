// Behavioural model of the ASAP7 fakeram7_256x34 macro
module fakeram7_256x34 (
    output reg  [33:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [33:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 34;

  `include "brd_fakeram_body.svh"

endmodule
