// DPI-C imports of the detector model, matching brd_det_dpi.h
`ifndef BRD_DET_DPI_SVH
`define BRD_DET_DPI_SVH

// Sector kinds for brd_det_dpi_channel
// A testbench uses only some of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */
localparam int BRD_DET_RANDOM = 0;
localparam int BRD_DET_GIVEN = 1;
localparam int BRD_DET_ASPERITY = 2;
localparam int BRD_DET_SLOTS = 16;
localparam int BRD_DET_PARAM_SETS = 8;
/* verilator lint_on UNUSEDPARAM */

// Configuration and parameter sets
import "DPI-C" function int brd_det_dpi_config(
  input int sample_w,
  input int w,
  input int a,
  input int e,
  input int n_bits,
  input int bm_shift,
  input int bm_max,
  input int pm_w
);
import "DPI-C" function void brd_det_dpi_param_word(
  input int set,
  input int offset,
  input int word
);
import "DPI-C" function int brd_det_dpi_param_read(
  input int set,
  input int offset
);
import "DPI-C" function int brd_det_dpi_train(
  input int set,
  input int seed,
  input int snr_centi_db,
  input int alike
);
import "DPI-C" function int brd_det_dpi_train_slots(
  input int set,
  input int first_slot,
  input int slots,
  input int n_bits
);

// Sector buffers
import "DPI-C" function int brd_det_dpi_channel(
  input int slot,
  input int seed,
  input int snr_centi_db,
  input int n_bits,
  input int kind
);
import "DPI-C" function void brd_det_dpi_set_bit(
  input int slot,
  input int k,
  input int value
);
import "DPI-C" function void brd_det_dpi_set_sample(
  input int slot,
  input int k,
  input int value
);
import "DPI-C" function int brd_det_dpi_sample(
  input int slot,
  input int k
);
import "DPI-C" function int brd_det_dpi_bit(
  input int slot,
  input int k
);

// Detection and expected output
import "DPI-C" function int brd_det_dpi_detect(
  input int slot,
  input int set,
  input int n_samples
);
import "DPI-C" function void brd_det_dpi_beat(
  input  int slot,
  input  int b,
  output int words[6]
);
import "DPI-C" function void brd_det_dpi_symbol(
  input  int slot,
  input  int m,
  output int hd,
  output int rel[15]
);
import "DPI-C" function void brd_det_dpi_metrics(
  input  int slot,
  input  int m,
  output int alpha[16],
  output int beta[16]
);

`endif
