// Detector configuration SAMPLE_W = 6, W = 64, A = 16, E = 2, N_BITS = 1,024
// Every configuration defines brd_det_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_det_tb_cfg_pkg;
  localparam int CFG_SAMPLE_W = 6;
  localparam int CFG_W = 64;
  localparam int CFG_A = 16;
  localparam int CFG_E = 2;
  localparam int CFG_N_BITS = 1024;
endpackage
/* verilator lint_on DECLFILENAME */
