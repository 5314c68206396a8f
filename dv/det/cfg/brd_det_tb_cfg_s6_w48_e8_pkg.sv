// Detector configuration SAMPLE_W = 6, W = 48, A = 12, E = 8, N_BITS = 776
// Every configuration defines brd_det_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_det_tb_cfg_pkg;
  localparam int CFG_SAMPLE_W = 6;
  localparam int CFG_W = 48;
  localparam int CFG_A = 12;
  localparam int CFG_E = 8;
  localparam int CFG_N_BITS = 776;
endpackage
/* verilator lint_on DECLFILENAME */
