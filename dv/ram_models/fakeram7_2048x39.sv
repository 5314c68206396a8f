// Behavioural model of the ASAP7 fakeram7_2048x39 macro
module fakeram7_2048x39 (
    output reg  [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam int DEPTH = 2048;
  localparam int WIDTH = 39;

  `include "brd_fakeram_body.svh"

endmodule
