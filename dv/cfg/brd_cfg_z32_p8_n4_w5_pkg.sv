// Test configuration Z = 32, P = 8, n_m = 4, W_m = 5
// Every configuration defines brd_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_cfg_pkg;
  localparam int CFG_Z = 32;
  localparam int CFG_P = 8;
  localparam int CFG_NB_COLS = 30;
  localparam int CFG_N_M = 4;
  localparam int CFG_W_M = 5;
endpackage
/* verilator lint_on DECLFILENAME */
