// Detector configuration SAMPLE_W = 7, W = 96, A = 20, E = 3, N_BITS = 2,000
// Every configuration defines brd_det_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_det_tb_cfg_pkg;
  localparam int CFG_SAMPLE_W = 7;
  localparam int CFG_W = 96;
  localparam int CFG_A = 20;
  localparam int CFG_E = 3;
  localparam int CFG_N_BITS = 2000;
endpackage
/* verilator lint_on DECLFILENAME */
