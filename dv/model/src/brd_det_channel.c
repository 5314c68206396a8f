/* Detector configuration and the partial-response channel with transition jitter */
#include <math.h>
#include <stdio.h>

#include "brd_det_model.h"

/* Same rounding on every host, see brd_rng.c */
#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif
#if defined(__clang__)
#pragma STDC FP_CONTRACT OFF
#endif

/* Target 1 + 2D + D^2, scaled to a peak of 1 */
const double brd_det_target[BRD_DET_TAPS] = {0.25, 0.5, 0.25};

static const double LN10 = 2.30258509299404568402;

/* Configuration */
void brd_det_cfg_default(brd_det_cfg_t *cfg) {
  brd_det_cfg_set(cfg, 8, 192, 32, 8, 36480, 12, 255, 12);
}

int brd_det_cfg_set(brd_det_cfg_t *cfg, int sample_w, int w, int a, int e, int n_bits,
                    int bm_shift, int bm_max, int pm_w) {
  int pre = 8 * ((a + 2 + 7) / 8);
  int post = 8 * ((a + 7) / 8);
  int64_t d = 0;

  if (sample_w < 6 || sample_w > 8 || w < 8 || w % 8 != 0 || w / 8 >= 256 || a < 0 ||
      a % 4 != 0 || w < pre + post || e < 2 || e > 8 || n_bits < 8 || n_bits % 8 != 0 ||
      bm_shift < 0 || bm_shift > 24 || bm_max < 1 || bm_max > 65535 || pm_w < 4 || pm_w > 30)
    return -1;
  cfg->sample_w = sample_w;
  cfg->w = w;
  cfg->a = a;
  cfg->e = e;
  cfg->n_bits = n_bits;
  cfg->bm_shift = bm_shift;
  cfg->bm_max = bm_max;
  cfg->pm_w = pm_w;
  while (((d * d) >> bm_shift) <= bm_max) d++;
  cfg->dmax = (int)d;
  if (5 * (int64_t)bm_max >= ((int64_t)1 << (pm_w - 1)))
    fprintf(stderr, "brd_det: PM_W %d does not hold five branch metrics of %d\n", pm_w, bm_max);
  return 0;
}

int brd_det_sample_min(const brd_det_cfg_t *cfg) { return -(1 << (cfg->sample_w - 1)); }

int brd_det_sample_max(const brd_det_cfg_t *cfg) { return (1 << (cfg->sample_w - 1)) - 1; }

/* Noise powers */
void brd_det_channel_default(brd_det_channel_t *channel, int sample_w, double snr_db) {
  channel->sample_w = sample_w;
  channel->snr_db = snr_db;
  channel->jitter_share = 0.5;
  channel->amplitude = 0.625 * (double)(1 << (sample_w - 1));
}

static double target_energy(const brd_det_channel_t *channel) {
  double energy = 0.0;
  int i;

  for (i = 0; i < BRD_DET_TAPS; i++) {
    double tap = channel->amplitude * brd_det_target[i];
    energy += tap * tap;
  }
  return energy;
}

double brd_det_noise_power(const brd_det_channel_t *channel) {
  return target_energy(channel) / brd_exp(channel->snr_db / 10.0 * LN10);
}

/* Random data has a transition every other bit, so jitter power is 2 sigma_j^2 E_h. */
double brd_det_jitter_sigma(const brd_det_channel_t *channel) {
  double power = channel->jitter_share * brd_det_noise_power(channel);
  return sqrt(power / (2.0 * target_energy(channel)));
}

double brd_det_white_sigma(const brd_det_channel_t *channel) {
  return sqrt((1.0 - channel->jitter_share) * brd_det_noise_power(channel));
}

/* Written bits to quantized samples */
void brd_det_channel_run(const brd_det_channel_t *channel, const uint8_t *bits, int n,
                         brd_rng_t *rng, int16_t *samples) {
  double tap[BRD_DET_TAPS];
  double jitter_sigma = brd_det_jitter_sigma(channel);
  double white_sigma = brd_det_white_sigma(channel);
  double shift[BRD_DET_TAPS] = {0.0, 0.0, 0.0};
  int level[BRD_DET_TAPS + 1] = {-1, -1, -1, -1};
  int low = -(1 << (channel->sample_w - 1));
  int high = (1 << (channel->sample_w - 1)) - 1;
  int k;
  int i;

  for (i = 0; i < BRD_DET_TAPS; i++) tap[i] = channel->amplitude * brd_det_target[i];

  for (k = 0; k < n; k++) {
    double jitter = jitter_sigma * brd_rng_gauss(rng);
    double white = white_sigma * brd_rng_gauss(rng);
    double y = 0.0;
    double rounded;

    /* History, newest first */
    for (i = BRD_DET_TAPS; i > 0; i--) level[i] = level[i - 1];
    for (i = BRD_DET_TAPS - 1; i > 0; i--) shift[i] = shift[i - 1];
    level[0] = bits[k] ? 1 : -1;
    shift[0] = jitter;

    /*
     * A transition late by s bit periods moves its step response g(n) to
     * g(n) - s h(n), to first order, and each transition is a step of +-2.
     */
    for (i = 0; i < BRD_DET_TAPS; i++) {
      double step = (double)(level[i] - level[i + 1]);
      y += tap[i] * (double)level[i];
      y -= step * shift[i] * tap[i];
    }
    y += white;

    rounded = floor(y + 0.5);
    if (rounded < (double)low) rounded = (double)low;
    if (rounded > (double)high) rounded = (double)high;
    samples[k] = (int16_t)rounded;
  }
}
