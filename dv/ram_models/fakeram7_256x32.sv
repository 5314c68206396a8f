// Behavioural model of the ASAP7 fakeram7_256x32 macro
module fakeram7_256x32 (
    output reg  [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 32;

  `include "brd_fakeram_body.svh"

endmodule
