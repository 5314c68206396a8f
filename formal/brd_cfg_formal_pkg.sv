// Formal configuration Z = 4, P = 2, NB_COLS = 4
// Every configuration defines brd_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_cfg_pkg;
  localparam int CFG_Z = 4;
  localparam int CFG_P = 2;
  localparam int CFG_NB_COLS = 4;
  localparam int CFG_N_M = 4;
  localparam int CFG_W_M = 6;
endpackage
/* verilator lint_on DECLFILENAME */
