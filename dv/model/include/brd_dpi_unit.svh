// DPI-C imports of the unit testbenches, matching brd_dpi_unit.h
`ifndef BRD_DPI_UNIT_SVH
`define BRD_DPI_UNIT_SVH

// Columns of a model row, more than NB_COLS of any configuration
/* verilator lint_off UNUSEDPARAM */
localparam int BRD_UNIT_COLS = 64;
/* verilator lint_on UNUSEDPARAM */

// Configuration and stimulus
import "DPI-C" function int brd_unit_init(
  input int n_m,
  input int w_m
);
import "DPI-C" function void brd_unit_seed(input int seed);
import "DPI-C" function int brd_unit_random(input int bound);
import "DPI-C" function int brd_unit_gf_mul(
  input int a,
  input int b
);
import "DPI-C" function int brd_unit_edge_coef(
  input int exp_a,
  input int exp_b,
  input int row
);

// Check node
import "DPI-C" function void brd_unit_row_clear(input int row);
import "DPI-C" function void brd_unit_row_add(
  input int row,
  input int column,
  input int v2c_hd,
  input int eta[16],
  input int value[16],
  input int fill
);
import "DPI-C" function void brd_unit_row_state(
  input  int row,
  output int beta,
  output int col_hd[64],
  output int min1  [16],
  output int idx1  [16],
  output int min2  [16],
  output int idx2  [16]
);
import "DPI-C" function void brd_unit_row_output(
  input int row,
  input int column,
  output int c2v_hd,
  output int c2v[16]
);

// Variable node
import "DPI-C" function void brd_unit_vnu_issue(
  input int app[16],
  input int c2v_hd,
  input int c2v[16],
  input int h,
  input int offset,
  output int t[16],
  output int v2c_hd,
  output int eta[16],
  output int value[16],
  output int fill
);
import "DPI-C" function void brd_unit_vnu_retire(
  input int t[16],
  input int c2v_hd,
  input int c2v[16],
  input int h,
  output int app[16]
);
import "DPI-C" function int brd_unit_hd(input int app[16]);

`endif
