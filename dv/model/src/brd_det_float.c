/* Floating-point full-sector max-log-MAP detector and the decoder's input symbols */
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

static double float_metric(const brd_det_float_params_t *fparams, const double *mean,
                           const int16_t *samples, int k, int p) {
  int c = p >> 2;
  double f = 0.0;
  double e;
  int i;

  for (i = 0; i < BRD_DET_TAPS; i++) {
    if (k - i >= 0) f += fparams->whiten[c][i] * (double)samples[k - i];
  }
  e = f - mean[p];
  return 0.5 * e * e + fparams->bias[c];
}

int brd_det_detect_float(const brd_det_float_params_t *fparams, const int16_t *samples,
                         int n_samples, uint8_t *hd, double *delta) {
  int n_symbols = n_samples / 4;
  double mean[BRD_DET_PATTERNS];
  double *metric;
  double *alpha;
  double state[BRD_DET_STATES];
  double next[BRD_DET_STATES];
  int k;
  int p;
  int s;
  int b;
  int m;

  if (n_samples < 4 || n_samples % 4 != 0) return -1;
  metric = (double *)malloc((size_t)n_samples * BRD_DET_PATTERNS * sizeof(double));
  alpha = (double *)malloc((size_t)n_symbols * BRD_DET_STATES * sizeof(double));
  if (!metric || !alpha) {
    free(metric);
    free(alpha);
    return -1;
  }
  for (p = 0; p < BRD_DET_PATTERNS; p++) mean[p] = brd_det_float_mean(fparams, p);
  for (k = 0; k < n_samples; k++) {
    for (p = 0; p < BRD_DET_PATTERNS; p++)
      metric[k * BRD_DET_PATTERNS + p] = float_metric(fparams, mean, samples, k, p);
  }

  /* Forward from bit 0 */
  for (s = 0; s < BRD_DET_STATES; s++) state[s] = 0.0;
  for (k = 0; k < n_samples; k++) {
    const double *bm = metric + k * BRD_DET_PATTERNS;
    for (b = 0; b < 2; b++) {
      for (s = 0; s < 8; s++) {
        double upper = state[2 * s] + bm[b * 16 + 2 * s];
        double lower = state[2 * s + 1] + bm[b * 16 + 2 * s + 1];
        next[b * 8 + s] = lower < upper ? lower : upper;
      }
    }
    memcpy(state, next, sizeof(state));
    if (k % 4 == 3) memcpy(alpha + (k / 4) * BRD_DET_STATES, state, sizeof(state));
  }

  /* Backward from the sector end */
  for (s = 0; s < BRD_DET_STATES; s++) state[s] = 0.0;
  for (k = n_samples; k >= 4; k--) {
    if (k % 4 == 0) {
      const double *forward = alpha + (k / 4 - 1) * BRD_DET_STATES;
      double total[BRD_DET_STATES];
      int z = 0;
      int eta;
      m = k / 4 - 1;
      for (s = 0; s < BRD_DET_STATES; s++) {
        total[s] = (forward[s] - forward[0]) + (state[s] - state[0]);
        if (total[s] < total[z]) z = s;
      }
      hd[m] = (uint8_t)z;
      for (eta = 1; eta < BRD_DET_STATES; eta++)
        delta[m * BRD_DET_NUM_DEV + eta - 1] = total[z ^ eta] - total[z];
    }
    if (k == 4) break;
    {
      const double *bm = metric + (k - 1) * BRD_DET_PATTERNS;
      for (s = 0; s < BRD_DET_STATES; s++) {
        double zero = bm[s] + state[s >> 1];
        double one = bm[16 + s] + state[8 + (s >> 1)];
        next[s] = one < zero ? one : zero;
      }
      memcpy(state, next, sizeof(state));
    }
  }

  free(metric);
  free(alpha);
  return 0;
}

/*
 * The fixed-point rule on a real difference: d nats are K d metric units, so
 * R = min(63, floor((GAIN K d + r) / 2^GAIN_SHIFT)) with the same r.
 */
int brd_det_float_reliability(const brd_det_params_t *params, double scale, double d) {
  double round = params->gain_shift > 0 ? ldexp(1.0, params->gain_shift - 1) : 0.0;
  double value = floor(ldexp((double)params->gain * scale * d + round, -params->gain_shift));
  if (value > (double)BRD_DET_REL_MAX) return BRD_DET_REL_MAX;
  return value < 0.0 ? 0 : (int)value;
}

/* Decoder input of a sector */
int brd_det_sector_symbols(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                           const brd_det_float_params_t *fparams, int detector,
                           const int16_t *samples, int n_samples, brd_sector_t *sector) {
  int n_symbols = n_samples / 4;
  uint8_t *hd = (uint8_t *)malloc((size_t)n_symbols);
  uint8_t *rel = (uint8_t *)malloc((size_t)n_symbols * BRD_DET_NUM_DEV);
  double *delta = (double *)malloc((size_t)n_symbols * BRD_DET_NUM_DEV * sizeof(double));
  int result = -1;
  int m;
  int eta;

  if (!hd || !rel || !delta || n_symbols > sector->n) goto done;
  if (detector == BRD_DET_FLOAT) {
    if (brd_det_detect_float(fparams, samples, n_samples, hd, delta) != 0) goto done;
    for (m = 0; m < n_symbols * BRD_DET_NUM_DEV; m++)
      rel[m] = (uint8_t)brd_det_float_reliability(params, fparams->scale, delta[m]);
  } else {
    if (brd_det_detect_fixed(cfg, params, samples, n_samples, BRD_DET_WINDOWED, BRD_DET_MODULO,
                             hd, rel, NULL) != 0)
      goto done;
    for (m = 0; m < n_symbols * BRD_DET_NUM_DEV; m++) delta[m] = (double)rel[m] / sector->qscale;
  }

  for (m = 0; m < n_symbols; m++) {
    sector->hd[m] = hd[m];
    sector->rel[m * BRD_Q] = 0;
    sector->llr[m * BRD_Q] = 0.0;
    for (eta = 1; eta < BRD_Q; eta++) {
      sector->rel[m * BRD_Q + eta] = rel[m * BRD_DET_NUM_DEV + eta - 1];
      sector->llr[m * BRD_Q + eta] = delta[m * BRD_DET_NUM_DEV + eta - 1];
    }
  }
  result = 0;

done:
  free(hd);
  free(rel);
  free(delta);
  return result;
}
