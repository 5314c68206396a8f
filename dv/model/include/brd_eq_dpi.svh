// DPI-C imports of the equalizer model, matching brd_eq_dpi.h
`ifndef BRD_EQ_DPI_SVH
`define BRD_EQ_DPI_SVH

// The model holds one register file and numbered slots. A slot holds the
// ADC samples of one read and, once run, its sector and traces. In every
// clock cycle the testbench calls, in this order:
//   brd_eq_dpi_read   for an APB read in its setup phase
//   brd_eq_dpi_latch  for a sector whose last output beat is accepted
//   brd_eq_dpi_start  for a read whose first beat is accepted
//   brd_eq_dpi_write  for an APB write in its access phase
//   brd_eq_dpi_count  for a sector whose last output beat was accepted in
//                     the cycle before
//   brd_eq_dpi_count_length  for a read closed at READ_BEATS_MAX without
//                     tlast, whose closing input beat was accepted in the
//                     cycle before
// brd_eq_dpi_run may be called any time after brd_eq_dpi_start, but runs
// must follow the order of the starts. brd_eq_dpi_read_open gives the
// model STATUS bit 1 as the testbench tracks it.

// A testbench uses only some of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */
localparam int BRD_EQ_SLOTS = 16;
localparam int BRD_EQ_TAPS_MAX = 14;

// Outcome words
localparam int BRD_EQ_OUT_FOUND = 0;
localparam int BRD_EQ_OUT_BEATS = 1;
localparam int BRD_EQ_OUT_DATA = 2;
localparam int BRD_EQ_OUT_SHORT = 3;
localparam int BRD_EQ_OUT_LENGTH_ERROR = 4;
localparam int BRD_EQ_OUT_FORMED = 5;
localparam int BRD_EQ_OUT_MARK_BEAT = 6;
localparam int BRD_EQ_OUT_K_END = 7;
localparam int BRD_EQ_OUT_LAST_DATA = 8;
localparam int BRD_EQ_OUT_FIRST_GLOBAL = 9;
localparam int BRD_EQ_OUT_WORDS = 10;

// Beat modes
localparam int BRD_EQ_ZPS = 0;
localparam int BRD_EQ_ACQ = 1;
localparam int BRD_EQ_SYNC = 2;
localparam int BRD_EQ_DATA = 3;
localparam int BRD_EQ_DRAIN = 4;
/* verilator lint_on UNUSEDPARAM */

// Model and registers. open returns -1 for parameters out of range and
// resets the model. write returns PSLVERR. read returns PSLVERR and the
// read data in data.
import "DPI-C" function int brd_eq_dpi_open(
  input int adc_w,
  input int out_w,
  input int n_taps,
  input int interp_taps,
  input int n_bits
);
import "DPI-C" function void brd_eq_dpi_reset();
import "DPI-C" function int brd_eq_dpi_write(
  input int addr,
  input int data,
  input int strb
);
import "DPI-C" function int brd_eq_dpi_read(
  input  int addr,
  output int data
);
import "DPI-C" function void brd_eq_dpi_read_open(input int open);

// Reads from the channel. channel writes the default format (preamble,
// mark, data_bits data bits, tail bits of tail) and samples it at the
// period ratio t (ADC samples a bit) with a random initial phase. gate is
// the preamble bit where the read gate opens, or -1 for a random one of
// the first 256. truncate keeps only that many input beats (0 keeps all).
// mark 0 writes preamble in place of the mark. It returns the number of
// input beats. preamble sets the preamble length of later reads (2,048
// after open). set_bit gives data bit k of the slot's next channel read;
// once data_bits bits are set they are written in place of random ones.
import "DPI-C" function int brd_eq_dpi_channel(
  input int  slot,
  input int  seed,
  input real t,
  input real pw50,
  input real snr_db,
  input real jitter_share,
  input int  gate,
  input int  data_bits,
  input int  tail,
  input int  truncate,
  input int  mark
);
import "DPI-C" function int brd_eq_dpi_preamble(input int preamble_bits);
import "DPI-C" function int brd_eq_dpi_set_bit(
  input int slot,
  input int k,
  input int value
);
import "DPI-C" function int brd_eq_dpi_adc_beat(
  input  int slot,
  input  int b,
  output int samples[8]
);
import "DPI-C" function int brd_eq_dpi_set_adc_beat(
  input int slot,
  input int b,
  input int samples[8]
);
import "DPI-C" function int brd_eq_dpi_adc_beats(input int slot);
import "DPI-C" function int brd_eq_dpi_bit(
  input int slot,
  input int k
);

// Running a read. start samples the registers and takes a pending
// COEF_LOAD. run takes the first beats input beats of the slot and returns
// the number of output beats. out_beat gives the signed output samples of
// beat b with tlast and tuser. trace gives beat m of the read: P(m) in
// units of 2^-20, T(m), TE(m), the mode and floor(p(m, 7)) + INTERP_TAPS / 2;
// it returns -1 when beat m was not formed.
import "DPI-C" function int brd_eq_dpi_start(
  input int slot,
  input int tag
);
import "DPI-C" function int brd_eq_dpi_run(
  input int slot,
  input int beats,
  input int length_error
);
import "DPI-C" function int brd_eq_dpi_out_beat(
  input  int slot,
  input  int b,
  output int samples[8],
  output int last,
  output int tag
);
import "DPI-C" function void brd_eq_dpi_outcome(
  input  int slot,
  output int words[BRD_EQ_OUT_WORDS]
);
import "DPI-C" function int brd_eq_dpi_trace(
  input  int     slot,
  input  int     m,
  output longint position,
  output int     period,
  output int     timing_error,
  output int     mode,
  output int     last_sample
);
import "DPI-C" function void brd_eq_dpi_latch(input int slot);
import "DPI-C" function void brd_eq_dpi_count(input int slot);
import "DPI-C" function void brd_eq_dpi_count_length();

// MMSE FIR of the channel at the default ADC gain, in COEF format,
// N_TAPS entries used
import "DPI-C" function int brd_eq_dpi_mmse(
  input  real pw50,
  input  real snr_db,
  input  real jitter_share,
  output int  coef[BRD_EQ_TAPS_MAX]
);

`endif
