/* Reference model of the noise-predictive soft-output detector */
#ifndef BRD_DET_MODEL_H
#define BRD_DET_MODEL_H

#include <stdint.h>

#include "brd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BRD_DET_STATES 16
#define BRD_DET_PATTERNS 32
#define BRD_DET_SETS 8
#define BRD_DET_TAPS 3
#define BRD_DET_BITS_PER_SYMBOL 4
#define BRD_DET_SAMPLES_PER_BEAT 8
#define BRD_DET_NUM_DEV 15
#define BRD_DET_REL_MAX 63
#define BRD_DET_WORDS_PER_BEAT 6

/* Register byte offsets and formats */
#define BRD_DET_REG_ID 0x000
#define BRD_DET_REG_GAIN 0x00C
#define BRD_DET_REG_SET 0x100
#define BRD_DET_REG_MEAN 0x200
#define BRD_DET_ID_VALUE 0x42445431u
#define BRD_DET_GAIN_MAX 255
#define BRD_DET_GAIN_SHIFT_MAX 15
#define BRD_DET_COEF_MIN (-128)
#define BRD_DET_COEF_MAX 127
#define BRD_DET_BIAS_MAX 255
#define BRD_DET_MEAN_MIN (-32768)
#define BRD_DET_MEAN_MAX 32767

/* Configuration, the top-level parameters and the package's word lengths */
typedef struct {
  int sample_w;
  int w;
  int a;
  int e;
  int n_bits;
  int bm_shift;
  int bm_max;
  int pm_w;
  int dmax; /* smallest D with floor(D * D / 2^bm_shift) > bm_max */
} brd_det_cfg_t;

void brd_det_cfg_default(brd_det_cfg_t *cfg);
int brd_det_cfg_set(brd_det_cfg_t *cfg, int sample_w, int w, int a, int e, int n_bits,
                    int bm_shift, int bm_max, int pm_w);
int brd_det_sample_min(const brd_det_cfg_t *cfg);
int brd_det_sample_max(const brd_det_cfg_t *cfg);

/* One parameter set in register formats */
typedef struct {
  int gain;
  int gain_shift;
  int coef[BRD_DET_SETS][BRD_DET_TAPS];
  int bias[BRD_DET_SETS];
  int mean[BRD_DET_PATTERNS];
} brd_det_params_t;

enum { BRD_DET_REG_OK = 0, BRD_DET_REG_UNMAPPED = -1, BRD_DET_REG_ILLEGAL = -2 };

void brd_det_params_reset(brd_det_params_t *params);
int brd_det_params_write(brd_det_params_t *params, int offset, uint32_t word);
int brd_det_params_read(const brd_det_params_t *params, int offset, uint32_t *word);

/* Unquantized parameters of the same trellis, metrics in nats */
typedef struct {
  double mu[BRD_DET_PATTERNS][BRD_DET_TAPS];    /* mean of y(k), y(k-1), y(k-2) given p */
  double whiten[BRD_DET_SETS][BRD_DET_TAPS];    /* prediction-error filter over sigma */
  double sigma[BRD_DET_SETS];                   /* prediction-error deviation, LSB */
  double bias[BRD_DET_SETS];                    /* ln sigma(c) less the smallest */
  double scale;                                 /* metric units per nat of the quantized set */
} brd_det_float_params_t;

double brd_det_float_mean(const brd_det_float_params_t *fparams, int p);

/* Channel */
typedef struct {
  int sample_w;
  double snr_db;
  double jitter_share; /* part of the noise power that is jitter */
  double amplitude;    /* noiseless peak, LSB */
} brd_det_channel_t;

extern const double brd_det_target[BRD_DET_TAPS];

void brd_det_channel_default(brd_det_channel_t *channel, int sample_w, double snr_db);
double brd_det_noise_power(const brd_det_channel_t *channel);
double brd_det_jitter_sigma(const brd_det_channel_t *channel);
double brd_det_white_sigma(const brd_det_channel_t *channel);
void brd_det_channel_run(const brd_det_channel_t *channel, const uint8_t *bits, int n,
                         brd_rng_t *rng, int16_t *samples);

/* Training */
typedef struct {
  int train_bits;
  int order;          /* predictor order, 1 or 2 */
  int alike;          /* one pooled predictor and no bias for all eight sets */
  double scale;       /* wanted metric units per nat, lowered if q would overflow */
  double rel_per_nat; /* reliability units per nat at the output */
} brd_det_train_opts_t;

void brd_det_train_opts_default(brd_det_train_opts_t *opts);

/* Unquantized training on given reads, samples[r][k] under bits[r][k] for k below n */
int brd_det_train_samples(const brd_det_train_opts_t *opts, const int16_t *const *samples,
                          const uint8_t *const *bits, int reads, int n,
                          brd_det_float_params_t *fparams);
int brd_det_train_float(const brd_det_channel_t *channel, const brd_det_train_opts_t *opts,
                        brd_rng_t *rng, brd_det_float_params_t *fparams);
void brd_det_quantize(const brd_det_cfg_t *cfg, const brd_det_train_opts_t *opts,
                      brd_det_float_params_t *fparams, brd_det_params_t *params);
int brd_det_train(const brd_det_cfg_t *cfg, const brd_det_channel_t *channel,
                  const brd_det_train_opts_t *opts, brd_rng_t *rng,
                  brd_det_float_params_t *fparams, brd_det_params_t *params);

/* Fixed-point detector */
enum { BRD_DET_FULL = 0, BRD_DET_WINDOWED = 1 };
enum { BRD_DET_WIDE = 0, BRD_DET_MODULO = 1 };

int brd_det_branch_metric(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                          const int16_t *samples, int k, int p);
int brd_det_reliability(const brd_det_params_t *params, int64_t d);
void brd_det_symbol_output(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                           const int64_t *alpha, const int64_t *beta, int modulo, uint8_t *hd,
                           uint8_t *rel, int32_t *delta);
int brd_det_detect_fixed(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                         const int16_t *samples, int n_samples, int windows, int modulo,
                         uint8_t *hd, uint8_t *rel, int32_t *delta);

/* The same, also giving alpha[m][16] and beta[m][16] of every symbol m at
   boundary 4m + 4, as its window's recursions hold them; either may be NULL */
int brd_det_detect_fixed_metrics(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                                 const int16_t *samples, int n_samples, int windows, int modulo,
                                 uint8_t *hd, uint8_t *rel, int32_t *delta, int64_t *alpha,
                                 int64_t *beta);

/* Floating-point full-sector detector */
int brd_det_detect_float(const brd_det_float_params_t *fparams, const int16_t *samples,
                         int n_samples, uint8_t *hd, double *delta);
int brd_det_float_reliability(const brd_det_params_t *params, double scale, double d);

/* Output beats, hd[n_symbols] and rel[n_symbols][15] */
void brd_det_pack_beat(const uint8_t *hd, const uint8_t *rel, int n_symbols, int b,
                       uint32_t words[BRD_DET_WORDS_PER_BEAT]);

/* Decoder input of a sector from either detector */
enum { BRD_DET_FIXED = 0, BRD_DET_FLOAT = 1 };

int brd_det_sector_symbols(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                           const brd_det_float_params_t *fparams, int detector,
                           const int16_t *samples, int n_samples, brd_sector_t *sector);

#ifdef __cplusplus
}
#endif

#endif
