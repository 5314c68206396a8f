/* DPI-C entry points of the equalizer model */
#ifndef BRD_EQ_DPI_H
#define BRD_EQ_DPI_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BRD_EQ_SLOTS 16
#define BRD_EQ_TAPS_MAX 14

/* Outcome words of brd_eq_dpi_outcome */
enum {
  BRD_EQ_OUT_FOUND = 0,        /* 1 when the mark was found */
  BRD_EQ_OUT_BEATS = 1,        /* output beats of the sector */
  BRD_EQ_OUT_DATA = 2,         /* n, data samples formed */
  BRD_EQ_OUT_SHORT = 3,        /* 1 for a short read */
  BRD_EQ_OUT_LENGTH_ERROR = 4, /* 1 when the read closed at READ_BEATS_MAX */
  BRD_EQ_OUT_FORMED = 5,       /* M, interpolated beats formed */
  BRD_EQ_OUT_MARK_BEAT = 6,    /* m_f, or -1 */
  BRD_EQ_OUT_K_END = 7,        /* k_end, or -1 */
  BRD_EQ_OUT_LAST_DATA = 8,    /* m_d, or -1 */
  BRD_EQ_OUT_FIRST_GLOBAL = 9, /* g of beat 0 of the read */
  BRD_EQ_OUT_WORDS = 10
};

/* Beat modes of brd_eq_dpi_trace */
enum { BRD_EQ_ZPS = 0, BRD_EQ_ACQ = 1, BRD_EQ_SYNC = 2, BRD_EQ_DATA = 3, BRD_EQ_DRAIN = 4 };

/* Model and registers */
int brd_eq_dpi_open(int adc_w, int out_w, int n_taps, int interp_taps, int n_bits);
void brd_eq_dpi_reset(void);
int brd_eq_dpi_write(int addr, int data, int strb);
int brd_eq_dpi_read(int addr, int *data);
void brd_eq_dpi_read_open(int open);

/* Reads from the channel */
int brd_eq_dpi_channel(int slot, int seed, double t, double pw50, double snr_db,
                       double jitter_share, int gate, int data_bits, int tail, int truncate,
                       int mark);
int brd_eq_dpi_preamble(int preamble_bits);
int brd_eq_dpi_set_bit(int slot, int k, int value);
int brd_eq_dpi_adc_beat(int slot, int b, int *samples);
int brd_eq_dpi_set_adc_beat(int slot, int b, const int *samples);
int brd_eq_dpi_adc_beats(int slot);
int brd_eq_dpi_bit(int slot, int k);

/* Running a read */
int brd_eq_dpi_start(int slot, int tag);
int brd_eq_dpi_run(int slot, int beats, int length_error);
int brd_eq_dpi_out_beat(int slot, int b, int *samples, int *last, int *tag);
void brd_eq_dpi_outcome(int slot, int *words);
int brd_eq_dpi_trace(int slot, int m, int64_t *position, int *period, int *timing_error,
                     int *mode, int *last_sample);
void brd_eq_dpi_latch(int slot);
void brd_eq_dpi_count(int slot);
void brd_eq_dpi_count_length(void);

/* Coefficients of an MMSE FIR in COEF format */
int brd_eq_dpi_mmse(double pw50, double snr_db, double jitter_share, int *coef);

#ifdef __cplusplus
}
#endif

#endif
