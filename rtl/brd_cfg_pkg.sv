// Shipped configuration
package brd_cfg_pkg;
  localparam int CFG_Z = 304;
  localparam int CFG_P = 16;
  localparam int CFG_NB_COLS = 30;
  localparam int CFG_N_M = 6;
  localparam int CFG_W_M = 6;
endpackage
