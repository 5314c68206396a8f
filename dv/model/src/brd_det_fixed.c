/* Fixed-point windowed detector and the output beat format */
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"

#define SYMBOL_STRIDE 96

typedef struct {
  const brd_det_cfg_t *cfg;
  int modulo;
  int64_t mask;
  int64_t half;
} metric_rule_t;

static int64_t reduce(const metric_rule_t *rule, int64_t value) {
  return rule->modulo ? (value & rule->mask) : value;
}

/* A difference read as a PM_W-bit two's complement number, or exactly */
static int64_t difference(const metric_rule_t *rule, int64_t a, int64_t b) {
  int64_t value = a - b;
  if (!rule->modulo) return value;
  value &= rule->mask;
  return value >= rule->half ? value - (rule->mask + 1) : value;
}

static int better(const metric_rule_t *rule, int64_t a, int64_t b) {
  return difference(rule, a, b) < 0;
}

/* Branch metric */
static int sample_at(const int16_t *samples, int k) { return k < 0 ? 0 : samples[k]; }

static int64_t filtered(const brd_det_params_t *params, const int16_t *samples, int k, int c) {
  int64_t f = 0;
  int i;

  for (i = 0; i < BRD_DET_TAPS; i++) f += (int64_t)params->coef[c][i] * sample_at(samples, k - i);
  return f;
}

static int metric_of(const brd_det_cfg_t *cfg, const brd_det_params_t *params, int64_t f, int p) {
  int64_t d = f - params->mean[p];
  int64_t metric;

  if (d < 0) d = -d;
  if (d > cfg->dmax) d = cfg->dmax;
  metric = ((d * d) >> cfg->bm_shift) + params->bias[p >> 2];
  return metric > cfg->bm_max ? cfg->bm_max : (int)metric;
}

int brd_det_branch_metric(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                          const int16_t *samples, int k, int p) {
  return metric_of(cfg, params, filtered(params, samples, k, p >> 2), p);
}

int brd_det_reliability(const brd_det_params_t *params, int64_t d) {
  int64_t round = params->gain_shift > 0 ? (int64_t)1 << (params->gain_shift - 1) : 0;
  int64_t value = ((int64_t)params->gain * d + round) >> params->gain_shift;
  return value > BRD_DET_REL_MAX ? BRD_DET_REL_MAX : (int)value;
}

/* One recursion step each way */
static void forward_step(const metric_rule_t *rule, const int *metric, const int64_t *alpha,
                         int64_t *next) {
  int b;
  int t;

  for (b = 0; b < 2; b++) {
    for (t = 0; t < 8; t++) {
      int64_t upper = reduce(rule, alpha[2 * t] + metric[b * 16 + 2 * t]);
      int64_t lower = reduce(rule, alpha[2 * t + 1] + metric[b * 16 + 2 * t + 1]);
      next[b * 8 + t] = better(rule, lower, upper) ? lower : upper;
    }
  }
}

static void backward_step(const metric_rule_t *rule, const int *metric, const int64_t *beta,
                          int64_t *next) {
  int s;

  for (s = 0; s < BRD_DET_STATES; s++) {
    int64_t zero = reduce(rule, metric[s] + beta[s >> 1]);
    int64_t one = reduce(rule, metric[16 + s] + beta[8 + (s >> 1)]);
    next[s] = better(rule, one, zero) ? one : zero;
  }
}

/* Hard decision and reliabilities of one symbol */
static void soft_output(const metric_rule_t *rule, const brd_det_params_t *params,
                        const int64_t *alpha, const int64_t *beta, uint8_t *hd, uint8_t *rel,
                        int32_t *delta) {
  int64_t total[BRD_DET_STATES];
  int z = 0;
  int v;
  int eta;

  for (v = 0; v < BRD_DET_STATES; v++) {
    total[v] = difference(rule, alpha[v], alpha[0]) + difference(rule, beta[v], beta[0]);
    if (total[v] < total[z]) z = v;
  }
  *hd = (uint8_t)z;
  for (eta = 1; eta < BRD_DET_STATES; eta++) {
    int64_t d = total[z ^ eta] - total[z];
    rel[eta - 1] = (uint8_t)brd_det_reliability(params, d);
    if (delta) delta[eta - 1] = (int32_t)d;
  }
}

static void set_rule(metric_rule_t *rule, const brd_det_cfg_t *cfg, int modulo) {
  rule->cfg = cfg;
  rule->modulo = modulo;
  rule->mask = ((int64_t)1 << cfg->pm_w) - 1;
  rule->half = (int64_t)1 << (cfg->pm_w - 1);
}

void brd_det_symbol_output(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                           const int64_t *alpha, const int64_t *beta, int modulo, uint8_t *hd,
                           uint8_t *rel, int32_t *delta) {
  metric_rule_t rule;

  set_rule(&rule, cfg, modulo);
  soft_output(&rule, params, alpha, beta, hd, rel, delta);
}

/*
 * windows = BRD_DET_FULL runs the sector as one window, and modulo =
 * BRD_DET_WIDE keeps exact metrics. The register-exact detector is
 * BRD_DET_WINDOWED with BRD_DET_MODULO.
 */
int brd_det_detect_fixed(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                         const int16_t *samples, int n_samples, int windows, int modulo,
                         uint8_t *hd, uint8_t *rel, int32_t *delta) {
  return brd_det_detect_fixed_metrics(cfg, params, samples, n_samples, windows, modulo, hd, rel,
                                      delta, NULL, NULL);
}

int brd_det_detect_fixed_metrics(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                                 const int16_t *samples, int n_samples, int windows, int modulo,
                                 uint8_t *hd, uint8_t *rel, int32_t *delta, int64_t *alpha,
                                 int64_t *beta) {
  metric_rule_t rule;
  int *metric;
  int64_t *stored;
  int length = windows == BRD_DET_FULL ? n_samples : cfg->w;
  int acquisition = windows == BRD_DET_FULL ? 0 : cfg->a;
  int window_count;
  int j;
  int k;
  int p;

  if (n_samples < 8 || n_samples % 8 != 0) return -1;
  set_rule(&rule, cfg, modulo);

  metric = (int *)malloc((size_t)n_samples * BRD_DET_PATTERNS * sizeof(int));
  stored = (int64_t *)malloc((size_t)(length / 4) * BRD_DET_STATES * sizeof(int64_t));
  if (!metric || !stored) {
    free(metric);
    free(stored);
    return -1;
  }
  /* The four patterns of a set share its filter output */
  for (k = 0; k < n_samples; k++) {
    int64_t f = 0;
    for (p = 0; p < BRD_DET_PATTERNS; p++) {
      if (p % 4 == 0) f = filtered(params, samples, k, p >> 2);
      metric[k * BRD_DET_PATTERNS + p] = metric_of(cfg, params, f, p);
    }
  }

  window_count = (n_samples + length - 1) / length;
  for (j = 0; j < window_count; j++) {
    int core_start = j * length;
    int core_end = core_start + length < n_samples ? core_start + length : n_samples;
    int forward_start = core_start - acquisition < 0 ? 0 : core_start - acquisition;
    int backward_start = core_end + acquisition < n_samples ? core_end + acquisition : n_samples;
    int64_t state[BRD_DET_STATES];
    int64_t next[BRD_DET_STATES];
    int boundary;

    /* Forward, alpha at the window's symbol boundaries */
    memset(state, 0, sizeof(state));
    for (k = forward_start; k < core_end; k++) {
      forward_step(&rule, metric + k * BRD_DET_PATTERNS, state, next);
      memcpy(state, next, sizeof(state));
      if (k >= core_start && (k - core_start) % 4 == 3) {
        memcpy(stored + ((k - core_start) / 4) * BRD_DET_STATES, state, sizeof(state));
        if (alpha) memcpy(alpha + (k / 4) * BRD_DET_STATES, state, sizeof(state));
      }
    }

    /* Backward, soft output at each boundary from the window end down */
    memset(state, 0, sizeof(state));
    boundary = backward_start;
    for (;;) {
      if (boundary <= core_end && (boundary - core_start) % 4 == 0) {
        int local = (boundary - core_start) / 4 - 1;
        int m = boundary / 4 - 1;
        soft_output(&rule, params, stored + local * BRD_DET_STATES, state, &hd[m],
                    &rel[m * BRD_DET_NUM_DEV], delta ? &delta[m * BRD_DET_NUM_DEV] : NULL);
        if (beta) memcpy(beta + m * BRD_DET_STATES, state, sizeof(state));
      }
      if (boundary == core_start + 4) break;
      backward_step(&rule, metric + (boundary - 1) * BRD_DET_PATTERNS, state, next);
      memcpy(state, next, sizeof(state));
      boundary--;
    }
  }

  free(metric);
  free(stored);
  return 0;
}

/* Output beats */
static void put_field(uint32_t *words, int position, int width, int value) {
  int bit;

  for (bit = 0; bit < width; bit++) {
    int at = position + bit;
    if ((value >> bit) & 1) words[at >> 5] |= 1u << (at & 31);
  }
}

void brd_det_pack_beat(const uint8_t *hd, const uint8_t *rel, int n_symbols, int b,
                       uint32_t words[BRD_DET_WORDS_PER_BEAT]) {
  int half;
  int eta;

  memset(words, 0, BRD_DET_WORDS_PER_BEAT * sizeof(uint32_t));
  for (half = 0; half < 2; half++) {
    int m = 2 * b + half;
    int base = half * SYMBOL_STRIDE;
    if (m < 0 || m >= n_symbols) continue;
    put_field(words, base, 4, hd[m]);
    for (eta = 1; eta <= BRD_DET_NUM_DEV; eta++)
      put_field(words, base + 4 + 6 * (eta - 1), 6, rel[m * BRD_DET_NUM_DEV + eta - 1]);
  }
}
