// Largest widths and taps, 512 data bits
// Every configuration defines brd_eq_tb_cfg_pkg, so the file name differs from it.
/* verilator lint_off DECLFILENAME */
package brd_eq_tb_cfg_pkg;
  localparam int CFG_ADC_W = 8;
  localparam int CFG_OUT_W = 8;
  localparam int CFG_N_TAPS = 14;
  localparam int CFG_INTERP_TAPS = 8;
  localparam int CFG_N_BITS = 512;
endpackage
/* verilator lint_on DECLFILENAME */
