/* Parameter sets: register words, training on known data and quantization */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"

/* Same rounding on every host, see brd_rng.c */
#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif
#if defined(__clang__)
#pragma STDC FP_CONTRACT OFF
#endif

static int sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1u;
  return (int)(value ^ sign) - (int)sign;
}

/* Register words */
void brd_det_params_reset(brd_det_params_t *params) {
  memset(params, 0, sizeof(*params));
  params->gain = 1;
  params->gain_shift = 0;
}

int brd_det_params_write(brd_det_params_t *params, int offset, uint32_t word) {
  int index;

  if (offset == BRD_DET_REG_GAIN) {
    if (word & ~0xFFFu) return BRD_DET_REG_ILLEGAL;
    params->gain = (int)(word & 0xFFu);
    params->gain_shift = (int)((word >> 8) & 0xFu);
    return BRD_DET_REG_OK;
  }
  if (offset >= BRD_DET_REG_SET && offset < BRD_DET_REG_SET + 4 * BRD_DET_SETS && offset % 4 == 0) {
    index = (offset - BRD_DET_REG_SET) / 4;
    params->coef[index][0] = sign_extend(word, 8);
    params->coef[index][1] = sign_extend(word >> 8, 8);
    params->coef[index][2] = sign_extend(word >> 16, 8);
    params->bias[index] = (int)(word >> 24);
    return BRD_DET_REG_OK;
  }
  if (offset >= BRD_DET_REG_MEAN && offset < BRD_DET_REG_MEAN + 4 * BRD_DET_PATTERNS &&
      offset % 4 == 0) {
    if (word & ~0xFFFFu) return BRD_DET_REG_ILLEGAL;
    params->mean[(offset - BRD_DET_REG_MEAN) / 4] = sign_extend(word, 16);
    return BRD_DET_REG_OK;
  }
  return BRD_DET_REG_UNMAPPED;
}

int brd_det_params_read(const brd_det_params_t *params, int offset, uint32_t *word) {
  int index;

  *word = 0;
  if (offset == BRD_DET_REG_GAIN) {
    *word = (uint32_t)(params->gain & 0xFF) | (uint32_t)(params->gain_shift & 0xF) << 8;
    return BRD_DET_REG_OK;
  }
  if (offset >= BRD_DET_REG_SET && offset < BRD_DET_REG_SET + 4 * BRD_DET_SETS && offset % 4 == 0) {
    index = (offset - BRD_DET_REG_SET) / 4;
    *word = ((uint32_t)params->coef[index][0] & 0xFFu) |
            ((uint32_t)params->coef[index][1] & 0xFFu) << 8 |
            ((uint32_t)params->coef[index][2] & 0xFFu) << 16 |
            ((uint32_t)params->bias[index] & 0xFFu) << 24;
    return BRD_DET_REG_OK;
  }
  if (offset >= BRD_DET_REG_MEAN && offset < BRD_DET_REG_MEAN + 4 * BRD_DET_PATTERNS &&
      offset % 4 == 0) {
    *word = (uint32_t)params->mean[(offset - BRD_DET_REG_MEAN) / 4] & 0xFFFFu;
    return BRD_DET_REG_OK;
  }
  return BRD_DET_REG_UNMAPPED;
}

double brd_det_float_mean(const brd_det_float_params_t *fparams, int p) {
  int c = p >> 2;
  double sum = 0.0;
  int i;

  for (i = 0; i < BRD_DET_TAPS; i++) sum += fparams->whiten[c][i] * fparams->mu[p][i];
  return sum;
}

void brd_det_train_opts_default(brd_det_train_opts_t *opts) {
  opts->train_bits = 1 << 18;
  opts->order = 2;
  opts->alike = 0;
  opts->scale = 16.0;
  opts->rel_per_nat = 2.0;
}

/* Sums of products of the noise n(k), n(k-1), n(k-2) of one set */
typedef struct {
  double count;
  double r[BRD_DET_TAPS][BRD_DET_TAPS];
} noise_stats_t;

static int pattern_at(const uint8_t *bits, int k) {
  int p = 0;
  int i;

  for (i = 0; i < 5; i++) p |= bits[k - i] << (4 - i);
  return p;
}

/* Least-squares predictor of n(k) from n(k-1) and n(k-2) */
static void fit_predictor(const noise_stats_t *stats, int order, double *filter, double *sigma) {
  double r[BRD_DET_TAPS][BRD_DET_TAPS];
  double w1 = 0.0;
  double w2 = 0.0;
  double error;
  int i;
  int j;

  /* Quantization noise of 1/12 LSB^2 keeps a clean channel from a zero deviation. */
  for (i = 0; i < BRD_DET_TAPS; i++) {
    for (j = 0; j < BRD_DET_TAPS; j++) {
      r[i][j] = stats->count > 0.0 ? stats->r[i][j] / stats->count : 0.0;
    }
    r[i][i] += 1.0 / 12.0;
  }

  if (order >= 2) {
    double det = r[1][1] * r[2][2] - r[1][2] * r[1][2];
    if (det > 1e-12 * r[1][1] * r[2][2]) {
      w1 = (r[0][1] * r[2][2] - r[0][2] * r[1][2]) / det;
      w2 = (r[0][2] * r[1][1] - r[0][1] * r[1][2]) / det;
    } else {
      w1 = r[0][1] / r[1][1];
    }
  } else if (order == 1) {
    w1 = r[0][1] / r[1][1];
  }

  error = r[0][0] - 2.0 * w1 * r[0][1] - 2.0 * w2 * r[0][2] + w1 * w1 * r[1][1] +
          2.0 * w1 * w2 * r[1][2] + w2 * w2 * r[2][2];
  if (error < 1.0 / 12.0) error = 1.0 / 12.0;
  *sigma = sqrt(error);
  filter[0] = 1.0 / *sigma;
  filter[1] = -w1 / *sigma;
  filter[2] = -w2 / *sigma;
}

/* Reads of n samples each, with the bits written under them. A pattern
   never spans two reads. */
int brd_det_train_samples(const brd_det_train_opts_t *opts, const int16_t *const *samples,
                          const uint8_t *const *bits, int reads, int n,
                          brd_det_float_params_t *fparams) {
  double count[BRD_DET_PATTERNS];
  noise_stats_t stats[BRD_DET_SETS];
  noise_stats_t pooled;
  double log_sigma_min = 0.0;
  int read;
  int k;
  int p;
  int c;
  int i;
  int j;

  if (reads < 1 || n < 64 || opts->order < 0 || opts->order > 2) return -1;
  memset(fparams, 0, sizeof(*fparams));
  memset(count, 0, sizeof(count));
  memset(stats, 0, sizeof(stats));
  memset(&pooled, 0, sizeof(pooled));

  /* Means of the three samples of each pattern */
  for (read = 0; read < reads; read++) {
    for (k = 4; k < n; k++) {
      p = pattern_at(bits[read], k);
      count[p] += 1.0;
      for (i = 0; i < BRD_DET_TAPS; i++) fparams->mu[p][i] += (double)samples[read][k - i];
    }
  }
  for (p = 0; p < BRD_DET_PATTERNS; p++) {
    for (i = 0; i < BRD_DET_TAPS; i++) {
      if (count[p] > 0.0) fparams->mu[p][i] /= count[p];
    }
  }

  /* Noise correlations of each set */
  for (read = 0; read < reads; read++) {
    for (k = 4; k < n; k++) {
      double noise[BRD_DET_TAPS];
      p = pattern_at(bits[read], k);
      c = p >> 2;
      for (i = 0; i < BRD_DET_TAPS; i++)
        noise[i] = (double)samples[read][k - i] - fparams->mu[p][i];
      stats[c].count += 1.0;
      for (i = 0; i < BRD_DET_TAPS; i++) {
        for (j = 0; j < BRD_DET_TAPS; j++) stats[c].r[i][j] += noise[i] * noise[j];
      }
    }
  }
  for (c = 0; c < BRD_DET_SETS; c++) {
    pooled.count += stats[c].count;
    for (i = 0; i < BRD_DET_TAPS; i++) {
      for (j = 0; j < BRD_DET_TAPS; j++) pooled.r[i][j] += stats[c].r[i][j];
    }
  }

  /* Whitening filters and biases */
  for (c = 0; c < BRD_DET_SETS; c++) {
    fit_predictor(opts->alike ? &pooled : &stats[c], opts->order, fparams->whiten[c],
                  &fparams->sigma[c]);
    if (c == 0 || brd_log(fparams->sigma[c]) < log_sigma_min)
      log_sigma_min = brd_log(fparams->sigma[c]);
  }
  for (c = 0; c < BRD_DET_SETS; c++) fparams->bias[c] = brd_log(fparams->sigma[c]) - log_sigma_min;
  fparams->scale = 1.0;
  return 0;
}

/* One read of known random bits through the detector's own channel */
int brd_det_train_float(const brd_det_channel_t *channel, const brd_det_train_opts_t *opts,
                        brd_rng_t *rng, brd_det_float_params_t *fparams) {
  int n = opts->train_bits;
  uint8_t *bits;
  int16_t *samples;
  const uint8_t *read_bits;
  const int16_t *read_samples;
  int status;
  int k;

  if (n < 64 || opts->order < 0 || opts->order > 2) return -1;
  bits = (uint8_t *)malloc((size_t)n);
  samples = (int16_t *)malloc((size_t)n * sizeof(int16_t));
  if (!bits || !samples) {
    free(bits);
    free(samples);
    return -1;
  }

  for (k = 0; k < n; k++) bits[k] = (uint8_t)(brd_rng_next(rng) >> 63);
  brd_det_channel_run(channel, bits, n, rng, samples);
  read_bits = bits;
  read_samples = samples;
  status = brd_det_train_samples(opts, &read_samples, &read_bits, 1, n, fparams);

  free(bits);
  free(samples);
  return status;
}

static int round_clamp(double value, int low, int high) {
  double rounded = floor(value + 0.5);
  if (rounded < (double)low) return low;
  if (rounded > (double)high) return high;
  return (int)rounded;
}

/*
 * Metric units per nat K give BM = K (e^2 / 2 + ln sigma), so the filter is
 * scaled by s with s^2 / 2^BM_SHIFT = K / 2. K is lowered until every q fits.
 */
void brd_det_quantize(const brd_det_cfg_t *cfg, const brd_det_train_opts_t *opts,
                      brd_det_float_params_t *fparams, brd_det_params_t *params) {
  double half_unit = ldexp(1.0, cfg->bm_shift - 1);
  double largest = 0.0;
  double scale = opts->scale;
  double s;
  double ratio;
  int c;
  int i;
  int p;
  int shift;

  for (c = 0; c < BRD_DET_SETS; c++) {
    for (i = 0; i < BRD_DET_TAPS; i++) {
      if (fabs(fparams->whiten[c][i]) > largest) largest = fabs(fparams->whiten[c][i]);
    }
  }
  s = sqrt(scale * half_unit);
  if (largest > 0.0 && s * largest > (double)BRD_DET_COEF_MAX + 0.49) {
    s = ((double)BRD_DET_COEF_MAX + 0.49) / largest;
    scale = s * s / half_unit;
  }
  fparams->scale = scale;

  brd_det_params_reset(params);
  for (c = 0; c < BRD_DET_SETS; c++) {
    for (i = 0; i < BRD_DET_TAPS; i++)
      params->coef[c][i] =
          round_clamp(s * fparams->whiten[c][i], BRD_DET_COEF_MIN, BRD_DET_COEF_MAX);
    params->bias[c] = round_clamp(scale * fparams->bias[c], 0, BRD_DET_BIAS_MAX);
  }

  /* Means through the quantized filter, so the center matches what F sees */
  for (p = 0; p < BRD_DET_PATTERNS; p++) {
    double mean = 0.0;
    c = p >> 2;
    for (i = 0; i < BRD_DET_TAPS; i++) mean += (double)params->coef[c][i] * fparams->mu[p][i];
    params->mean[p] = round_clamp(mean, BRD_DET_MEAN_MIN, BRD_DET_MEAN_MAX);
  }

  /* Largest GAIN_SHIFT whose GAIN still fits */
  ratio = opts->rel_per_nat / scale;
  params->gain = round_clamp(ratio, 1, BRD_DET_GAIN_MAX);
  params->gain_shift = 0;
  for (shift = BRD_DET_GAIN_SHIFT_MAX; shift > 0; shift--) {
    double gain = floor(ldexp(ratio, shift) + 0.5);
    if (gain <= (double)BRD_DET_GAIN_MAX) {
      params->gain = gain < 1.0 ? 1 : (int)gain;
      params->gain_shift = shift;
      break;
    }
  }
}

int brd_det_train(const brd_det_cfg_t *cfg, const brd_det_channel_t *channel,
                  const brd_det_train_opts_t *opts, brd_rng_t *rng,
                  brd_det_float_params_t *fparams, brd_det_params_t *params) {
  if (brd_det_train_float(channel, opts, rng, fparams) != 0) return -1;
  brd_det_quantize(cfg, opts, fparams, params);
  return 0;
}
