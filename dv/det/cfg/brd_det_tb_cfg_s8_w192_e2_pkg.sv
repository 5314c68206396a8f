// Detector configuration SAMPLE_W = 8, W = 192, A = 32, E = 2, N_BITS = 36,480
// Every configuration defines brd_det_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_det_tb_cfg_pkg;
  localparam int CFG_SAMPLE_W = 8;
  localparam int CFG_W = 192;
  localparam int CFG_A = 32;
  localparam int CFG_E = 2;
  localparam int CFG_N_BITS = 36480;
endpackage
/* verilator lint_on DECLFILENAME */
