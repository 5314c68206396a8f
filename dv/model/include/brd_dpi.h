/* DPI-C entry points of the reference model */
#ifndef BRD_DPI_H
#define BRD_DPI_H

#include <stdint.h>

/* The simulator's svdpi.h is used when it is on the include path. */
#if defined(__has_include)
#if __has_include(<svdpi.h>)
#include <svdpi.h>
#endif
#endif
#ifndef INCLUDED_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Sector kinds for brd_model_build */
enum {
  BRD_SECTOR_AWGN = 0,
  BRD_SECTOR_ZERO = 1,
  BRD_SECTOR_BURST = 2,
  BRD_SECTOR_TIE = 3,
  BRD_SECTOR_CUSTOM = 4,
  BRD_SECTOR_RANDOM = 5
};

#define BRD_SLOTS 16

/* Configuration */
int brd_model_init(const char *code_path, int z, int p, int nb_cols, int n_m, int w_m);
int brd_model_beats_in(void);
int brd_model_beats_out(void);
int brd_model_edge_coef(int layer, int column, int row);
int brd_model_gf_mul(int a, int b);
int brd_model_gf_inv(int a);

/* Sector construction */
int brd_model_build(int slot, int kind, int seed, double ebn0_db, double qscale, int burst_start,
                    int burst_length);
void brd_model_set_symbol(int slot, int n, int hd, const int *rel);
void brd_model_get_symbol(int slot, int n, int *hd, int *rel);
void brd_model_input_beat(int slot, int m, svBitVecVal *beat);
void brd_model_set_input_beat(int slot, int m, const svBitVecVal *beat);
void brd_model_set_framing(int slot, int beats, int length_error);

/* Decoding and expected output */
int brd_model_decode(int slot, int offset, int limit, int retry_enable, int retry_offset,
                     int retry_limit, int tag);
unsigned long long brd_model_output_beat(int slot, int m);
void brd_model_result(int slot, int *iterations, int *converged, int *unsatisfied, int *changed,
                      int *retry, int *length_error);
int brd_model_hd(int slot, int n);
int brd_model_app(int slot, int n, int x);
int brd_model_trace_unsatisfied(int slot, int iteration);

/* Unit-level functions */
void brd_model_vnu_issue(const int *app, int c2v_hd, const int *c2v, int h, int offset, int *t,
                         int *v2c_hd, int *eta, int *value, int *fill);
void brd_model_vnu_retire(const int *t, int c2v_hd, const int *c2v, int h, int *app);
void brd_model_cnu_clear(void);
void brd_model_cnu_add(int column, int v2c_hd, const int *eta, const int *value, int fill);
void brd_model_cnu_output(int column, int *c2v_hd, int *c2v);
void brd_model_cnu_state(int eta, int *min1, int *idx1, int *min2, int *idx2);
int brd_model_cnu_beta(void);

#ifdef __cplusplus
}
#endif

#endif
