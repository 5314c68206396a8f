// Behavioural model of the ASAP7 fakeram7_128x64 macro
module fakeram7_128x64 (
    output reg  [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam int DEPTH = 128;
  localparam int WIDTH = 64;

  `include "brd_fakeram_body.svh"

endmodule
