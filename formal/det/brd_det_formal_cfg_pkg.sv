// Detector configuration of the formal proofs
package brd_det_formal_cfg_pkg;

  localparam int SAMPLE_W = 6;
  localparam int W = 16;
  localparam int A = 4;
  localparam int E = 2;
  localparam int N_BITS = 24;

endpackage
