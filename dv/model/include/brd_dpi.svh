// DPI-C imports of the reference model, matching brd_dpi.h
`ifndef BRD_DPI_SVH
`define BRD_DPI_SVH

// Sector kinds for brd_model_build
// A testbench uses only some of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */
localparam int BRD_SECTOR_AWGN = 0;
localparam int BRD_SECTOR_ZERO = 1;
localparam int BRD_SECTOR_BURST = 2;
localparam int BRD_SECTOR_TIE = 3;
localparam int BRD_SECTOR_CUSTOM = 4;
localparam int BRD_SECTOR_RANDOM = 5;
localparam int BRD_SLOTS = 16;
/* verilator lint_on UNUSEDPARAM */

// Configuration
import "DPI-C" function int brd_model_init(
  input string code_path,
  input int z,
  input int p,
  input int nb_cols,
  input int n_m,
  input int w_m
);
import "DPI-C" function int brd_model_beats_in();
import "DPI-C" function int brd_model_beats_out();
import "DPI-C" function int brd_model_edge_coef(
  input int layer,
  input int column,
  input int row
);
import "DPI-C" function int brd_model_gf_mul(
  input int a,
  input int b
);
import "DPI-C" function int brd_model_gf_inv(input int a);

// Sector construction
import "DPI-C" function int brd_model_build(
  input int  slot,
  input int  kind,
  input int  seed,
  input real ebn0_db,
  input real qscale,
  input int  burst_start,
  input int  burst_length
);
import "DPI-C" function void brd_model_set_symbol(
  input int slot,
  input int n,
  input int hd,
  input int rel [15]
);
import "DPI-C" function void brd_model_get_symbol(
  input  int slot,
  input  int n,
  output int hd,
  output int rel [15]
);
import "DPI-C" function void brd_model_input_beat(
  input int slot,
  input int m,
  output bit [191:0] beat
);
import "DPI-C" function void brd_model_set_input_beat(
  input int slot,
  input int m,
  input bit [191:0] beat
);
import "DPI-C" function void brd_model_set_framing(
  input int slot,
  input int beats,
  input int length_error
);

// Decoding and expected output
import "DPI-C" function int brd_model_decode(
  input int slot,
  input int offset,
  input int limit,
  input int retry_enable,
  input int retry_offset,
  input int retry_limit,
  input int tag
);
import "DPI-C" function longint unsigned brd_model_output_beat(
  input int slot,
  input int m
);
import "DPI-C" function void brd_model_result(
  input  int slot,
  output int iterations,
  output int converged,
  output int unsatisfied,
  output int changed,
  output int retry,
  output int length_error
);
import "DPI-C" function int brd_model_hd(
  input int slot,
  input int n
);
import "DPI-C" function int brd_model_app(
  input int slot,
  input int n,
  input int x
);
import "DPI-C" function int brd_model_trace_unsatisfied(
  input int slot,
  input int iteration
);

// Unit-level functions
import "DPI-C" function void brd_model_vnu_issue(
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
import "DPI-C" function void brd_model_vnu_retire(
  input int t[16],
  input int c2v_hd,
  input int c2v[16],
  input int h,
  output int app[16]
);
import "DPI-C" function void brd_model_cnu_clear();
import "DPI-C" function void brd_model_cnu_add(
  input int column,
  input int v2c_hd,
  input int eta[16],
  input int value[16],
  input int fill
);
import "DPI-C" function void brd_model_cnu_output(
  input int column,
  output int c2v_hd,
  output int c2v[16]
);
import "DPI-C" function void brd_model_cnu_state(
  input  int eta,
  output int min1,
  output int idx1,
  output int min2,
  output int idx2
);
import "DPI-C" function int brd_model_cnu_beta();

`endif
