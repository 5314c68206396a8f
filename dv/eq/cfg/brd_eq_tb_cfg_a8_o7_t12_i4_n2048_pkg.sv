// Four interpolator taps at the widest ADC, 2,048 data bits
// Every configuration defines brd_eq_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_eq_tb_cfg_pkg;
  localparam int CFG_ADC_W = 8;
  localparam int CFG_OUT_W = 7;
  localparam int CFG_N_TAPS = 12;
  localparam int CFG_INTERP_TAPS = 4;
  localparam int CFG_N_BITS = 2048;
endpackage
/* verilator lint_on DECLFILENAME */
