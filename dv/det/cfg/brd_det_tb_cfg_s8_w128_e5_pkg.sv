// Detector configuration SAMPLE_W = 8, W = 128, A = 24, E = 5, N_BITS = 4,096
// Every configuration defines brd_det_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_det_tb_cfg_pkg;
  localparam int CFG_SAMPLE_W = 8;
  localparam int CFG_W = 128;
  localparam int CFG_A = 24;
  localparam int CFG_E = 5;
  localparam int CFG_N_BITS = 4096;
endpackage
/* verilator lint_on DECLFILENAME */
