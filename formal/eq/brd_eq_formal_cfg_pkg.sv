// Equalizer configuration of the formal proofs
package brd_eq_formal_cfg_pkg;

  localparam int ADC_W = 6;
  localparam int OUT_W = 6;
  localparam int N_TAPS = 6;
  localparam int INTERP_TAPS = 4;
  localparam int N_BITS = 16;

endpackage
