/* Self-tests of the detector model */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_dpi.h"
#include "brd_det_model.h"

static int passed;
static int failed;

static void report(int ok, const char *name, const char *detail) {
  if (ok) {
    printf("PASS %s\n", name);
    passed++;
  } else {
    printf("FAIL %s: %s\n", name, detail);
    failed++;
  }
  fflush(stdout);
}

typedef struct {
  int n;
  uint8_t *bits;
  int16_t *samples;
  uint8_t *hd[2];
  uint8_t *rel[2];
  int32_t *delta[2];
} buffers_t;

static int buffers_alloc(buffers_t *buffers, int n) {
  int i;

  memset(buffers, 0, sizeof(*buffers));
  buffers->n = n;
  buffers->bits = (uint8_t *)calloc((size_t)n, 1);
  buffers->samples = (int16_t *)calloc((size_t)n, sizeof(int16_t));
  if (!buffers->bits || !buffers->samples) return -1;
  for (i = 0; i < 2; i++) {
    buffers->hd[i] = (uint8_t *)calloc((size_t)n / 4, 1);
    buffers->rel[i] = (uint8_t *)calloc((size_t)n / 4 * BRD_DET_NUM_DEV, 1);
    buffers->delta[i] = (int32_t *)calloc((size_t)n / 4 * BRD_DET_NUM_DEV, sizeof(int32_t));
    if (!buffers->hd[i] || !buffers->rel[i] || !buffers->delta[i]) return -1;
  }
  return 0;
}

static void buffers_free(buffers_t *buffers) {
  int i;

  free(buffers->bits);
  free(buffers->samples);
  for (i = 0; i < 2; i++) {
    free(buffers->hd[i]);
    free(buffers->rel[i]);
    free(buffers->delta[i]);
  }
  memset(buffers, 0, sizeof(*buffers));
}

static int random_int(brd_rng_t *rng, int low, int high) {
  return low + (int)(brd_rng_next(rng) % (uint64_t)(high - low + 1));
}

static void random_params(brd_rng_t *rng, brd_det_params_t *params, int coef_limit,
                          int mean_limit, int bias_limit) {
  int c;
  int i;
  int p;

  brd_det_params_reset(params);
  params->gain = random_int(rng, 0, 255);
  params->gain_shift = random_int(rng, 0, 15);
  for (c = 0; c < BRD_DET_SETS; c++) {
    for (i = 0; i < BRD_DET_TAPS; i++) params->coef[c][i] = random_int(rng, -coef_limit, coef_limit);
    params->bias[c] = random_int(rng, 0, bias_limit);
  }
  for (p = 0; p < BRD_DET_PATTERNS; p++) params->mean[p] = random_int(rng, -mean_limit, mean_limit);
}

static void random_bits(brd_rng_t *rng, uint8_t *bits, int n) {
  int k;
  for (k = 0; k < n; k++) bits[k] = (uint8_t)(brd_rng_next(rng) >> 63);
}

static int count_symbol_errors(const uint8_t *bits, const uint8_t *hd, int n_symbols) {
  int errors = 0;
  int m;
  int i;

  for (m = 0; m < n_symbols; m++) {
    int value = 0;
    for (i = 0; i < 4; i++) value |= bits[4 * m + i] << i;
    errors += value != hd[m];
  }
  return errors;
}

static int count_differences(const buffers_t *buffers, int n_symbols) {
  int errors = 0;
  int m;

  for (m = 0; m < n_symbols; m++) {
    errors += buffers->hd[0][m] != buffers->hd[1][m];
    errors += memcmp(buffers->rel[0] + m * BRD_DET_NUM_DEV, buffers->rel[1] + m * BRD_DET_NUM_DEV,
                     BRD_DET_NUM_DEV) != 0;
    errors += memcmp(buffers->delta[0] + m * BRD_DET_NUM_DEV,
                     buffers->delta[1] + m * BRD_DET_NUM_DEV,
                     BRD_DET_NUM_DEV * sizeof(int32_t)) != 0;
  }
  return errors;
}

/* Hand-computed branch metrics */
static void test_branch_metric(void) {
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  int16_t samples[4] = {100, -20, 50, 127};
  int errors = 0;
  char detail[160] = "";

  brd_det_cfg_default(&cfg);
  report(cfg.dmax == 1024, "DMAX of BM_SHIFT 12 and BM_MAX 255 is 1024", "wrong DMAX");
  brd_det_cfg_set(&cfg, 8, 192, 32, 8, 36480, 10, 100, 12);
  report(cfg.dmax == 322, "DMAX of BM_SHIFT 10 and BM_MAX 100 is 322", "wrong DMAX");
  brd_det_cfg_default(&cfg);

  brd_det_params_reset(&params);
  params.coef[3][0] = 2;
  params.coef[3][1] = -1;
  params.coef[3][2] = 3;
  params.bias[3] = 3;
  params.mean[13] = 10;
  params.mean[12] = 500;
  params.mean[14] = -5000;
  params.coef[5][0] = 8;
  params.bias[5] = 20;
  params.mean[20] = 16;

  /* k = 0: F = 2 * 100 = 200, y(-1) = y(-2) = 0, D = 190, 36100 >> 12 = 8, plus 3 */
  errors += brd_det_branch_metric(&cfg, &params, samples, 0, 13) != 11;
  /* k = 2: F = 100 + 20 + 300 = 420, D = 80 from M = 500, 6400 >> 12 = 1, plus 3 */
  errors += brd_det_branch_metric(&cfg, &params, samples, 2, 12) != 4;
  /* k = 2: D = 5420 is limited to 1024, 256 plus 3 saturates at 255 */
  errors += brd_det_branch_metric(&cfg, &params, samples, 2, 14) != 255;
  /* k = 3: F = 8 * 127 = 1016, D = 1000, 1000000 >> 12 = 244, plus 20 saturates */
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 20) != 255;
  /* k = 3: M(21) = 0 gives D = 1016, 252 plus 20 saturates */
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 21) != 255;
  params.bias[5] = 2;
  /* 1016 * 1016 = 1032256, >> 12 = 252, plus 2 = 254 */
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 21) != 254;
  /* D = 1023 is below DMAX: 1046529 >> 12 = 255, plus 2 saturates */
  params.mean[22] = 1016 - 1023;
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 22) != 255;
  params.bias[5] = 0;
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 22) != 255;
  /* F below M by 64 gives 1 */
  params.mean[23] = 1016 + 64;
  errors += brd_det_branch_metric(&cfg, &params, samples, 3, 23) != 1;
  snprintf(detail, sizeof(detail), "%d of 9 metrics differ from the hand values", errors);
  report(errors == 0, "branch metric by hand", detail);
}

/* Hand-computed reliabilities and symbol decisions */
static void test_soft_output(void) {
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  int64_t alpha[BRD_DET_STATES];
  int64_t beta[BRD_DET_STATES];
  uint8_t hd;
  uint8_t rel[BRD_DET_NUM_DEV];
  int32_t delta[BRD_DET_NUM_DEV];
  int errors = 0;
  int v;
  char detail[160] = "";

  brd_det_cfg_default(&cfg);
  brd_det_params_reset(&params);

  /* GAIN_SHIFT 0: no rounding term, saturation at 63 */
  params.gain = 3;
  params.gain_shift = 0;
  errors += brd_det_reliability(&params, 0) != 0;
  errors += brd_det_reliability(&params, 10) != 30;
  errors += brd_det_reliability(&params, 21) != 63;
  errors += brd_det_reliability(&params, 22) != 63;
  /* GAIN_SHIFT 2: r = 2 */
  params.gain = 5;
  params.gain_shift = 2;
  errors += brd_det_reliability(&params, 1) != 1;  /* 7 >> 2 */
  errors += brd_det_reliability(&params, 3) != 4;  /* 17 >> 2 */
  errors += brd_det_reliability(&params, 50) != 63; /* 252 >> 2 */
  errors += brd_det_reliability(&params, 51) != 63;
  params.gain = 2;
  errors += brd_det_reliability(&params, 1) != 1; /* half rounds up, 4 >> 2 */
  params.gain = 1;
  errors += brd_det_reliability(&params, 1) != 0; /* 3 >> 2 */
  params.gain = 255;
  params.gain_shift = 15;
  errors += brd_det_reliability(&params, 128) != 1; /* (32640 + 16384) >> 15 */
  snprintf(detail, sizeof(detail), "%d of 11 reliabilities differ", errors);
  report(errors == 0, "reliability rounding and saturation", detail);

  /*
   * Wrapped metrics in 12 bits: alpha(0) = 4090 and alpha(v) = 4090 + 6v - 4096
   * for v >= 1, so da(v) = 6v. beta(v) = 20 - 2v with beta(9) = 11, so
   * L(v) = 4v except L(9) = 54 - 9 = 45, and L(0) = 0 is least.
   */
  errors = 0;
  for (v = 0; v < BRD_DET_STATES; v++) {
    alpha[v] = v == 0 ? 4090 : (4090 + 6 * v) % 4096;
    beta[v] = 20 - 2 * v;
  }
  beta[9] = 11;
  params.gain = 1;
  params.gain_shift = 0;
  brd_det_symbol_output(&cfg, &params, alpha, beta, BRD_DET_MODULO, &hd, rel, delta);
  errors += hd != 0;
  for (v = 1; v < BRD_DET_STATES; v++) {
    int expected = v == 9 ? 45 : 4 * v;
    errors += delta[v - 1] != expected;
    errors += rel[v - 1] != (expected > 63 ? 63 : expected);
  }
  snprintf(detail, sizeof(detail), "z %d, %d fields differ", hd, errors);
  report(errors == 0, "soft output from wrapped alpha and beta", detail);

  /* Ties: L(6) = L(9) = L(12) = -13 is least, so z = 6 and R(15) = L(9) - L(6) = 0 */
  errors = 0;
  for (v = 0; v < BRD_DET_STATES; v++) {
    alpha[v] = 4000 + v;
    beta[v] = 100 - v;
  }
  beta[6] = 100 - 6 - 13;
  beta[9] = 100 - 9 - 13;
  beta[12] = 100 - 12 - 13;
  brd_det_symbol_output(&cfg, &params, alpha, beta, BRD_DET_MODULO, &hd, rel, delta);
  errors += hd != 6;
  errors += delta[(6 ^ 9) - 1] != 0 || delta[(6 ^ 12) - 1] != 0;
  errors += delta[(6 ^ 0) - 1] != 13 || rel[(6 ^ 0) - 1] != 13;
  snprintf(detail, sizeof(detail), "z %d, %d fields differ", hd, errors);
  report(errors == 0, "ties go to the lowest symbol value", detail);
}

/*
 * A short sector by exhaustive search: every path of its bits and of the four
 * bits before it, with no end condition, is the max-log rule itself.
 */
static void brute_force(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                        const int16_t *samples, int n, int32_t *delta, uint8_t *hd) {
  int n_symbols = n / 4;
  int64_t *best = (int64_t *)malloc((size_t)n_symbols * 16 * sizeof(int64_t));
  int *metric = (int *)malloc((size_t)n * 32 * sizeof(int));
  uint32_t path;
  int k;
  int m;
  int p;

  for (k = 0; k < n; k++) {
    for (p = 0; p < 32; p++) metric[k * 32 + p] = brd_det_branch_metric(cfg, params, samples, k, p);
  }
  for (m = 0; m < n_symbols * 16; m++) best[m] = INT64_MAX;
  /* Bit i of path is b(i - 4) */
  for (path = 0; path < (1u << (n + 4)); path++) {
    int64_t total = 0;
    for (k = 0; k < n; k++) {
      p = 0;
      for (m = 0; m < 5; m++) p |= (int)((path >> (k + 4 - m)) & 1u) << (4 - m);
      total += metric[k * 32 + p];
    }
    for (m = 0; m < n_symbols; m++) {
      int v = (int)((path >> (4 * m + 4)) & 0xFu);
      if (total < best[m * 16 + v]) best[m * 16 + v] = total;
    }
  }
  for (m = 0; m < n_symbols; m++) {
    int z = 0;
    int eta;
    for (eta = 1; eta < 16; eta++) {
      if (best[m * 16 + eta] < best[m * 16 + z]) z = eta;
    }
    hd[m] = (uint8_t)z;
    for (eta = 1; eta < 16; eta++)
      delta[m * 15 + eta - 1] = (int32_t)(best[m * 16 + (z ^ eta)] - best[m * 16 + z]);
  }
  free(best);
  free(metric);
}

static void test_exhaustive(void) {
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  brd_rng_t rng;
  buffers_t buffers;
  int32_t delta[4 * 15];
  uint8_t hd[4];
  int lengths[2] = {8, 16};
  int trial;
  int errors = 0;
  int cases = 0;
  char detail[160] = "";

  brd_det_cfg_default(&cfg);
  brd_rng_seed(&rng, 11, 1);
  buffers_alloc(&buffers, 16);
  for (trial = 0; trial < 12; trial++) {
    int n = lengths[trial % 2];
    int k;
    int m;
    random_params(&rng, &params, 12, 2000, 40);
    for (k = 0; k < n; k++) buffers.samples[k] = (int16_t)random_int(&rng, -128, 127);
    brute_force(&cfg, &params, buffers.samples, n, delta, hd);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    for (m = 0; m < n / 4; m++) {
      errors += hd[m] != buffers.hd[0][m];
      errors += memcmp(delta + m * 15, buffers.delta[0] + m * 15, 15 * sizeof(int32_t)) != 0;
    }
    cases += n / 4;
  }
  buffers_free(&buffers);
  snprintf(detail, sizeof(detail), "%d differences over %d symbols", errors, cases);
  report(errors == 0, "one- and two-beat sectors against exhaustive search", detail);
}

/*
 * Windows by constrained search: L(v) of a symbol is the best path over the
 * bits its window reads, with the boundary state held at v.
 */
static void constrained_search(const brd_det_cfg_t *cfg, const brd_det_params_t *params,
                               const int16_t *samples, int n, int32_t *delta, uint8_t *hd) {
  int windows = (n + cfg->w - 1) / cfg->w;
  int j;

  for (j = 0; j < windows; j++) {
    int first = j * cfg->w - cfg->a < 0 ? 0 : j * cfg->w - cfg->a;
    int end = (j + 1) * cfg->w + cfg->a > n ? n : (j + 1) * cfg->w + cfg->a;
    int core_end = (j + 1) * cfg->w > n ? n : (j + 1) * cfg->w;
    int m;
    for (m = j * cfg->w / 4; m < core_end / 4; m++) {
      int64_t best[16];
      int v;
      int z = 0;
      int eta;
      for (v = 0; v < 16; v++) {
        int64_t metric[16];
        int64_t next[16];
        int k;
        int s;
        for (s = 0; s < 16; s++) metric[s] = 0;
        for (k = first; k < end; k++) {
          for (s = 0; s < 16; s++) next[s] = INT64_MAX;
          for (s = 0; s < 16; s++) {
            int b;
            if (metric[s] == INT64_MAX) continue;
            for (b = 0; b < 2; b++) {
              int to = b * 8 + s / 2;
              int64_t candidate =
                  metric[s] + brd_det_branch_metric(cfg, params, samples, k, b * 16 + s);
              if (candidate < next[to]) next[to] = candidate;
            }
          }
          for (s = 0; s < 16; s++) metric[s] = next[s];
          if (k == 4 * m + 3) {
            for (s = 0; s < 16; s++) {
              if (s != v) metric[s] = INT64_MAX;
            }
          }
        }
        best[v] = INT64_MAX;
        for (s = 0; s < 16; s++) {
          if (metric[s] < best[v]) best[v] = metric[s];
        }
      }
      for (v = 1; v < 16; v++) {
        if (best[v] < best[z]) z = v;
      }
      hd[m] = (uint8_t)z;
      for (eta = 1; eta < 16; eta++) delta[m * 15 + eta - 1] = (int32_t)(best[z ^ eta] - best[z]);
    }
  }
}

static void test_windows(void) {
  static const int shapes[][5] = {
      /* w, a, samples, snr centi-dB, tables: trained, random or weak */
      {192, 32, 1000, 900, 0}, {80, 32, 488, 600, 0}, {104, 12, 320, 0, 1},
      {192, 32, 392, 0, 1},    {192, 32, 1000, 0, 2}, {80, 32, 488, 0, 2}};
  brd_rng_t rng;
  int shape;

  static const char *table_names[3] = {"trained", "random tables", "weak tables"};

  brd_rng_seed(&rng, 71, 7);
  for (shape = 0; shape < (int)(sizeof(shapes) / sizeof(shapes[0])); shape++) {
    brd_det_cfg_t cfg;
    brd_det_params_t params;
    brd_det_float_params_t fparams;
    brd_det_channel_t channel;
    brd_det_train_opts_t opts;
    buffers_t buffers;
    int n = shapes[shape][2];
    int differences = 0;
    int k;
    int m;
    char name[160];
    char detail[160];

    brd_det_cfg_set(&cfg, 8, shapes[shape][0], shapes[shape][1], 8, 36480, 12, 255, 12);
    buffers_alloc(&buffers, n);
    if (shapes[shape][4]) {
      /* Weak tables keep metrics small, so the recursions take long to agree */
      if (shapes[shape][4] == 1)
        random_params(&rng, &params, 10, 2000, 40);
      else
        random_params(&rng, &params, 2, 300, 2);
      for (k = 0; k < n; k++) buffers.samples[k] = (int16_t)random_int(&rng, -128, 127);
    } else {
      brd_det_channel_default(&channel, cfg.sample_w, shapes[shape][3] / 100.0);
      brd_det_train_opts_default(&opts);
      brd_det_train(&cfg, &channel, &opts, &rng, &fparams, &params);
      random_bits(&rng, buffers.bits, n);
      brd_det_channel_run(&channel, buffers.bits, n, &rng, buffers.samples);
    }
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    constrained_search(&cfg, &params, buffers.samples, n, buffers.delta[1], buffers.hd[1]);
    for (m = 0; m < n / 4; m++) {
      differences += buffers.hd[0][m] != buffers.hd[1][m];
      differences += memcmp(buffers.delta[0] + m * 15, buffers.delta[1] + m * 15,
                            15 * sizeof(int32_t)) != 0;
    }
    snprintf(name, sizeof(name), "windows against constrained search, W %d A %d, %d samples, %s",
             cfg.w, cfg.a, n, table_names[shapes[shape][4]]);
    snprintf(detail, sizeof(detail), "%d differences", differences);
    report(differences == 0, name, detail);
    buffers_free(&buffers);
  }
}

/* Random tables on uniform samples (kind 0), or a trained set on the channel
   (kind 1), with an asperity over the second quarter (kind 2) */
static void fill_sector(brd_rng_t *rng, const brd_det_cfg_t *cfg, double snr_db, int kind,
                        brd_det_params_t *params, buffers_t *buffers) {
  brd_det_float_params_t fparams;
  brd_det_channel_t channel;
  brd_det_train_opts_t opts;
  int n = buffers->n;
  int k;

  brd_det_channel_default(&channel, cfg->sample_w, snr_db);
  brd_det_train_opts_default(&opts);
  if (kind == 0) {
    random_params(rng, params, 127, 2000, 40);
    for (k = 0; k < n; k++)
      buffers->samples[k] =
          (int16_t)random_int(rng, brd_det_sample_min(cfg), brd_det_sample_max(cfg));
    return;
  }
  brd_det_train(cfg, &channel, &opts, rng, &fparams, params);
  random_bits(rng, buffers->bits, n);
  brd_det_channel_run(&channel, buffers->bits, n, rng, buffers->samples);
  if (kind == 2) {
    for (k = n / 4; k < n / 2; k++) buffers->samples[k] = (int16_t)brd_det_sample_max(cfg);
  }
}

/* Modulo recursion against exact metrics, same windows */
static void test_modulo(void) {
  static const int shapes[][6] = {
      /* sample_w, w, a, n_bits, samples, params kind */
      {8, 192, 32, 36480, 36480, 0}, {8, 192, 32, 36480, 36480, 1},
      {8, 192, 32, 36480, 2000, 2},  {6, 72, 28, 4096, 4096, 1},
      {7, 80, 32, 8000, 808, 0},     {8, 2040, 0, 8192, 8192, 1},
  };
  int shape;
  brd_rng_t rng;

  brd_rng_seed(&rng, 21, 2);
  for (shape = 0; shape < (int)(sizeof(shapes) / sizeof(shapes[0])); shape++) {
    brd_det_cfg_t cfg;
    brd_det_params_t params;
    buffers_t buffers;
    int n = shapes[shape][4];
    int kind = shapes[shape][5];
    int differences;
    char name[160];
    char detail[160];

    brd_det_cfg_set(&cfg, shapes[shape][0], shapes[shape][1], shapes[shape][2], 8,
                    shapes[shape][3], 12, 255, 12);
    buffers_alloc(&buffers, n);
    /* Random tables put every metric near saturation */
    fill_sector(&rng, &cfg, 12.0, kind, &params, &buffers);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_WIDE,
                         buffers.hd[1], buffers.rel[1], buffers.delta[1]);
    differences = count_differences(&buffers, n / 4);
    snprintf(name, sizeof(name), "modulo equals exact metrics, SAMPLE_W %d W %d A %d, %d samples, %s",
             cfg.sample_w, cfg.w, cfg.a, n,
             kind == 0 ? "random tables" : kind == 1 ? "trained" : "asperity");
    snprintf(detail, sizeof(detail), "%d differences", differences);
    report(differences == 0, name, detail);
    buffers_free(&buffers);
  }
}

/* Clean channel: windows and the full sector both return the written bits */
static void test_clean(void) {
  static const int shapes[][4] = {
      /* sample_w, w, a, samples */
      {8, 192, 32, 36480}, {6, 80, 32, 9600}, {8, 192, 32, 200}, {7, 104, 12, 1000}};
  int shape;
  brd_rng_t rng;

  brd_rng_seed(&rng, 31, 3);
  for (shape = 0; shape < (int)(sizeof(shapes) / sizeof(shapes[0])); shape++) {
    brd_det_cfg_t cfg;
    brd_det_params_t params;
    brd_det_float_params_t fparams;
    brd_det_channel_t channel;
    brd_det_train_opts_t opts;
    buffers_t buffers;
    int n = shapes[shape][3];
    int windowed;
    int full;
    int soft;
    double *delta = (double *)malloc((size_t)n / 4 * 15 * sizeof(double));
    char name[160];
    char detail[160];

    brd_det_cfg_set(&cfg, shapes[shape][0], shapes[shape][1], shapes[shape][2], 8, 36480, 12,
                    255, 12);
    buffers_alloc(&buffers, n);
    brd_det_channel_default(&channel, cfg.sample_w, 30.0);
    brd_det_train_opts_default(&opts);
    brd_det_train(&cfg, &channel, &opts, &rng, &fparams, &params);
    random_bits(&rng, buffers.bits, n);
    brd_det_channel_run(&channel, buffers.bits, n, &rng, buffers.samples);

    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_FULL, BRD_DET_WIDE,
                         buffers.hd[1], buffers.rel[1], buffers.delta[1]);
    windowed = count_symbol_errors(buffers.bits, buffers.hd[0], n / 4);
    full = count_symbol_errors(buffers.bits, buffers.hd[1], n / 4);
    snprintf(name, sizeof(name), "clean channel, windows and full sector, SAMPLE_W %d W %d A %d, %d bits",
             cfg.sample_w, cfg.w, cfg.a, n);
    snprintf(detail, sizeof(detail), "%d and %d symbol errors", windowed, full);
    report(windowed == 0 && full == 0, name, detail);

    brd_det_detect_float(&fparams, buffers.samples, n, buffers.hd[1], delta);
    soft = count_symbol_errors(buffers.bits, buffers.hd[1], n / 4);
    snprintf(name, sizeof(name), "clean channel, float detector, SAMPLE_W %d, %d bits",
             cfg.sample_w, n);
    snprintf(detail, sizeof(detail), "%d symbol errors", soft);
    report(soft == 0, name, detail);

    free(delta);
    buffers_free(&buffers);
  }
}

/* Short sectors: a sector within one window is the full-sector recursion */
static void test_short(void) {
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  brd_det_float_params_t fparams;
  brd_det_channel_t channel;
  brd_det_train_opts_t opts;
  brd_rng_t rng;
  buffers_t buffers;
  int lengths[] = {8, 16, 40, 184, 192};
  int index;
  int differences = 0;
  int errors = 0;
  char detail[160];

  brd_det_cfg_default(&cfg);
  brd_rng_seed(&rng, 41, 4);
  brd_det_channel_default(&channel, cfg.sample_w, 14.0);
  brd_det_train_opts_default(&opts);
  brd_det_train(&cfg, &channel, &opts, &rng, &fparams, &params);
  buffers_alloc(&buffers, 600);
  for (index = 0; index < (int)(sizeof(lengths) / sizeof(lengths[0])); index++) {
    int n = lengths[index];
    random_bits(&rng, buffers.bits, n);
    brd_det_channel_run(&channel, buffers.bits, n, &rng, buffers.samples);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_FULL, BRD_DET_WIDE,
                         buffers.hd[1], buffers.rel[1], buffers.delta[1]);
    differences += count_differences(&buffers, n / 4);
  }
  snprintf(detail, sizeof(detail), "%d differences", differences);
  report(differences == 0, "sectors of one window equal the full-sector recursion", detail);

  /* Short sectors past one window return the written bits at 25 dB */
  brd_det_channel_default(&channel, cfg.sample_w, 25.0);
  {
    int longer[] = {200, 232, 384, 392, 600};
    for (index = 0; index < (int)(sizeof(longer) / sizeof(longer[0])); index++) {
      int n = longer[index];
      random_bits(&rng, buffers.bits, n);
      brd_det_channel_run(&channel, buffers.bits, n, &rng, buffers.samples);
      brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                           buffers.hd[0], buffers.rel[0], buffers.delta[0]);
      errors += count_symbol_errors(buffers.bits, buffers.hd[0], n / 4);
    }
    errors += brd_det_detect_fixed(&cfg, &params, buffers.samples, 12, BRD_DET_WINDOWED,
                                   BRD_DET_MODULO, buffers.hd[0], buffers.rel[0], NULL) == 0;
    snprintf(detail, sizeof(detail), "%d symbol errors or accepted bad lengths", errors);
    report(errors == 0, "short sectors past one window at 25 dB", detail);
  }
  buffers_free(&buffers);
}


/* Alpha and beta at the symbol boundaries, as the engine testbench reads them */
static int wrapped_difference(const brd_det_cfg_t *cfg, int64_t a, int64_t b) {
  return (int)((a - b) & (((int64_t)1 << cfg->pm_w) - 1));
}

static void test_metrics(void) {
  static const int shapes[][5] = {
      /* sample_w, w, a, samples, params kind */
      {8, 192, 32, 36480, 1}, {8, 192, 32, 6144, 0}, {8, 192, 32, 4000, 2},
      {6, 64, 16, 2048, 1},   {7, 96, 20, 1000, 1},
  };
  int shape;
  brd_rng_t rng;

  brd_rng_seed(&rng, 23, 4);
  for (shape = 0; shape < (int)(sizeof(shapes) / sizeof(shapes[0])); shape++) {
    brd_det_cfg_t cfg;
    brd_det_params_t params;
    buffers_t buffers;
    int n = shapes[shape][3];
    int kind = shapes[shape][4];
    int symbols = n / 4;
    int64_t *metrics[2][2];
    int errors = 0;
    int m;
    int v;
    int k;
    int mode;
    char name[160];
    char detail[160];

    brd_det_cfg_set(&cfg, shapes[shape][0], shapes[shape][1], shapes[shape][2], 8, 36480, 12, 255,
                    12);
    buffers_alloc(&buffers, n);
    for (mode = 0; mode < 2; mode++) {
      metrics[mode][0] = (int64_t *)calloc((size_t)symbols * BRD_DET_STATES, sizeof(int64_t));
      metrics[mode][1] = (int64_t *)calloc((size_t)symbols * BRD_DET_STATES, sizeof(int64_t));
    }
    fill_sector(&rng, &cfg, 11.0, kind, &params, &buffers);

    /* Same outputs with and without the metrics */
    brd_det_detect_fixed(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO,
                         buffers.hd[0], buffers.rel[0], buffers.delta[0]);
    brd_det_detect_fixed_metrics(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED,
                                 BRD_DET_MODULO, buffers.hd[1], buffers.rel[1], buffers.delta[1],
                                 metrics[0][0], metrics[0][1]);
    errors += count_differences(&buffers, symbols);
    brd_det_detect_fixed_metrics(&cfg, &params, buffers.samples, n, BRD_DET_WINDOWED,
                                 BRD_DET_WIDE, buffers.hd[1], buffers.rel[1], buffers.delta[1],
                                 metrics[1][0], metrics[1][1]);

    for (m = 0; m < symbols; m++) {
      const int64_t *alpha = metrics[0][0] + m * BRD_DET_STATES;
      const int64_t *beta = metrics[0][1] + m * BRD_DET_STATES;
      uint8_t hd;
      uint8_t rel[BRD_DET_NUM_DEV];

      /* The soft output of each symbol comes from exactly these two sets */
      brd_det_symbol_output(&cfg, &params, alpha, beta, BRD_DET_MODULO, &hd, rel, NULL);
      errors += hd != buffers.hd[0][m];
      errors += memcmp(rel, buffers.rel[0] + m * BRD_DET_NUM_DEV, sizeof(rel)) != 0;

      /* Wrapped metrics, whose differences match the exact recursion's */
      for (v = 0; v < BRD_DET_STATES; v++) {
        for (k = 0; k < 2; k++) {
          const int64_t *wrapped = metrics[0][k] + m * BRD_DET_STATES;
          const int64_t *exact = metrics[1][k] + m * BRD_DET_STATES;
          errors += wrapped[v] < 0 || wrapped[v] >= ((int64_t)1 << cfg.pm_w);
          errors += wrapped_difference(&cfg, wrapped[v], wrapped[0]) !=
                    wrapped_difference(&cfg, exact[v], exact[0]);
        }
      }
    }

    /* The backward pass of the last window starts at the sector end */
    for (v = 0; v < BRD_DET_STATES; v++)
      errors += metrics[0][1][(symbols - 1) * BRD_DET_STATES + v] != 0;

    snprintf(name, sizeof(name),
             "alpha and beta at every boundary, SAMPLE_W %d W %d A %d, %d samples, %s",
             cfg.sample_w, cfg.w, cfg.a, n,
             kind == 0 ? "random tables" : kind == 1 ? "trained" : "asperity");
    snprintf(detail, sizeof(detail), "%d checks failed", errors);
    report(errors == 0, name, detail);
    for (mode = 0; mode < 2; mode++) {
      free(metrics[mode][0]);
      free(metrics[mode][1]);
    }
    buffers_free(&buffers);
  }
}

/* Output beats against the decoder's own unpacking */
static void test_packing(void) {
  brd_rng_t rng;
  brd_sector_t sector;
  uint8_t hd[8];
  uint8_t rel[8 * 15];
  uint32_t words[6];
  int errors = 0;
  int b;
  int m;
  int eta;
  char detail[160];

  brd_rng_seed(&rng, 51, 5);
  for (m = 0; m < 8; m++) {
    hd[m] = (uint8_t)random_int(&rng, 0, 15);
    for (eta = 0; eta < 15; eta++) rel[m * 15 + eta] = (uint8_t)random_int(&rng, 0, 63);
  }
  brd_sector_alloc(&sector, 8);
  for (b = 0; b < 4; b++) {
    brd_det_pack_beat(hd, rel, 8, b, words);
    errors += (words[2] >> 30) != 0 || (words[5] >> 30) != 0;
    brd_sector_unpack_beat(&sector, b, words);
  }
  for (m = 0; m < 8; m++) {
    errors += sector.hd[m] != hd[m];
    for (eta = 1; eta < 16; eta++) errors += sector.rel[m * 16 + eta] != rel[m * 15 + eta - 1];
  }
  brd_sector_free(&sector);

  /* Symbol 1 z = 0xA at bits 99:96, its R(15) = 0x2B at bits 189:184 */
  memset(hd, 0, sizeof(hd));
  memset(rel, 0, sizeof(rel));
  hd[1] = 0xA;
  rel[1 * 15 + 14] = 0x2B;
  rel[0] = 0x3F;
  brd_det_pack_beat(hd, rel, 2, 0, words);
  errors += words[0] != 0x3F0u || words[1] != 0 || words[2] != 0 || words[3] != 0xAu ||
            words[4] != 0 || words[5] != 0x2Bu << 24;
  snprintf(detail, sizeof(detail), "%d fields differ", errors);
  report(errors == 0, "output beat packing", detail);
}

/* Register words carry a trained set exactly */
static void test_registers(void) {
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  brd_det_params_t copy;
  brd_det_float_params_t fparams;
  brd_det_channel_t channel;
  brd_det_train_opts_t opts;
  brd_rng_t rng;
  uint32_t word;
  int errors = 0;
  int offset;
  int index;
  char detail[160];

  brd_det_cfg_default(&cfg);
  brd_rng_seed(&rng, 61, 6);
  brd_det_channel_default(&channel, cfg.sample_w, 13.0);
  brd_det_train_opts_default(&opts);
  brd_det_train(&cfg, &channel, &opts, &rng, &fparams, &params);
  params.coef[2][1] = -128;
  params.bias[4] = 255;
  params.mean[7] = -32768;
  params.mean[8] = 32767;

  brd_det_params_reset(&copy);
  for (offset = 0; offset < 0x300; offset += 4) {
    if (brd_det_params_read(&params, offset, &word) == BRD_DET_REG_OK)
      errors += brd_det_params_write(&copy, offset, word) != BRD_DET_REG_OK;
  }
  errors += memcmp(&params, &copy, sizeof(params)) != 0;

  /* Reset values, refused words and unmapped offsets */
  brd_det_params_reset(&copy);
  brd_det_params_read(&copy, BRD_DET_REG_GAIN, &word);
  errors += word != 0x001;
  errors += brd_det_params_write(&copy, BRD_DET_REG_GAIN, 0x1000) != BRD_DET_REG_ILLEGAL;
  errors += brd_det_params_write(&copy, BRD_DET_REG_MEAN + 8, 0x10000) != BRD_DET_REG_ILLEGAL;
  errors += brd_det_params_write(&copy, BRD_DET_REG_SET + 2, 0) != BRD_DET_REG_UNMAPPED;
  errors += brd_det_params_write(&copy, BRD_DET_REG_SET + 32, 0) != BRD_DET_REG_UNMAPPED;
  errors += brd_det_params_write(&copy, BRD_DET_REG_MEAN + 128, 0) != BRD_DET_REG_UNMAPPED;
  errors += brd_det_params_read(&copy, BRD_DET_REG_ID, &word) != BRD_DET_REG_UNMAPPED;
  brd_det_params_read(&copy, BRD_DET_REG_GAIN, &word);
  errors += word != 0x001;

  /* Field placement */
  brd_det_params_write(&copy, BRD_DET_REG_SET + 4, 0x80FF017Fu);
  errors += copy.coef[1][0] != 127 || copy.coef[1][1] != 1 || copy.coef[1][2] != -1 ||
            copy.bias[1] != 128;
  brd_det_params_write(&copy, BRD_DET_REG_MEAN + 4 * 31, 0x8001u);
  errors += copy.mean[31] != -32767;
  brd_det_params_write(&copy, BRD_DET_REG_GAIN, 0xA80u);
  errors += copy.gain != 0x80 || copy.gain_shift != 10;

  /* The trained set stays within its formats and gives some gain */
  for (index = 0; index < BRD_DET_SETS; index++) {
    errors += fparams.sigma[index] <= 0.0;
  }
  snprintf(detail, sizeof(detail), "%d fields differ", errors);
  report(errors == 0, "parameter register round trip", detail);
}

/* DPI entry points */
static void test_dpi(void) {
  int words[6];
  int hd;
  int rel[15];
  int errors = 0;
  int beats;
  int b;
  int k;
  int eta;
  char detail[160];

  printf("     the DPI test makes three bad calls on purpose\n");
  fflush(stdout);
  errors += brd_det_dpi_config(8, 192, 30, 8, 36480, 12, 255, 12) == 0;
  errors += brd_det_dpi_config(8, 192, 32, 8, 36480, 12, 255, 12) != 0;
  errors += brd_det_dpi_param_read(3, BRD_DET_REG_GAIN) != 1;
  brd_det_dpi_param_word(3, BRD_DET_REG_SET + 8, (int)0xC0FE0102u);
  errors += brd_det_dpi_param_read(3, BRD_DET_REG_SET + 8) != (int)0xC0FE0102u;
  errors += brd_det_dpi_train(2, 5, 1500, 0) != 0;
  errors += brd_det_dpi_train(4, 5, 1500, 1) != 0;
  for (k = 1; k < 8; k++) {
    errors += brd_det_dpi_param_read(4, BRD_DET_REG_SET + 4 * k) !=
              brd_det_dpi_param_read(4, BRD_DET_REG_SET);
  }

  /* Random bits at 15 dB, an asperity, and given bits */
  errors += brd_det_dpi_channel(0, 9, 1500, 36480, BRD_DET_RANDOM) != 0;
  beats = brd_det_dpi_detect(0, 2, 36480);
  errors += beats != 4560;
  for (b = 0; b < beats; b += 97) {
    int half;
    brd_det_dpi_beat(0, b, words);
    for (half = 0; half < 2; half++) {
      brd_det_dpi_symbol(0, 2 * b + half, &hd, rel);
      errors += (words[3 * half] & 0xF) != hd;
      errors += ((words[3 * half] >> 4) & 0x3F) != rel[0];
    }
  }

  for (k = 0; k < beats * 2; k += 211) {
    int alpha[BRD_DET_STATES];
    int beta[BRD_DET_STATES];
    int64_t alpha_wide[BRD_DET_STATES];
    int64_t beta_wide[BRD_DET_STATES];
    brd_det_cfg_t cfg;
    brd_det_params_t params;
    uint8_t symbol_hd;
    uint8_t symbol_rel[BRD_DET_NUM_DEV];

    /* The soft output needs only GAIN and GAIN_SHIFT of the set */
    brd_det_dpi_metrics(0, k, alpha, beta);
    brd_det_dpi_symbol(0, k, &hd, rel);
    brd_det_cfg_default(&cfg);
    brd_det_params_reset(&params);
    brd_det_params_write(&params, BRD_DET_REG_GAIN,
                         (uint32_t)brd_det_dpi_param_read(2, BRD_DET_REG_GAIN));
    for (eta = 0; eta < BRD_DET_STATES; eta++) {
      alpha_wide[eta] = alpha[eta];
      beta_wide[eta] = beta[eta];
      errors += alpha[eta] < 0 || alpha[eta] >= 1 << cfg.pm_w;
      errors += beta[eta] < 0 || beta[eta] >= 1 << cfg.pm_w;
    }
    brd_det_symbol_output(&cfg, &params, alpha_wide, beta_wide, BRD_DET_MODULO, &symbol_hd,
                          symbol_rel, NULL);
    errors += symbol_hd != hd;
    for (eta = 0; eta < BRD_DET_NUM_DEV; eta++) errors += symbol_rel[eta] != rel[eta];
  }

  errors += brd_det_dpi_channel(1, 9, 1500, 800, BRD_DET_ASPERITY) != 0;
  for (k = 0; k < 800; k++) {
    int forced = k >= 200 && k < 400;
    errors += forced && brd_det_dpi_sample(1, k) != 127;
  }
  errors += brd_det_dpi_detect(1, 2, 800) != 100;
  errors += brd_det_dpi_detect(1, 2, 804) >= 0;
  errors += brd_det_dpi_detect(1, 2, 808) >= 0;

  for (k = 0; k < 64; k++) brd_det_dpi_set_bit(2, k, (k / 3) & 1);
  errors += brd_det_dpi_channel(2, 3, 3000, 64, BRD_DET_GIVEN) != 0;
  for (k = 0; k < 64; k++) errors += brd_det_dpi_bit(2, k) != ((k / 3) & 1);
  errors += brd_det_dpi_detect(2, 2, 64) != 8;
  for (k = 0; k < 16; k++) {
    int value = 0;
    brd_det_dpi_symbol(2, k, &hd, rel);
    for (eta = 0; eta < 4; eta++) value |= brd_det_dpi_bit(2, 4 * k + eta) << eta;
    errors += hd != value;
  }
  brd_det_dpi_set_sample(2, 5, -100);
  errors += brd_det_dpi_sample(2, 5) != -100;

  snprintf(detail, sizeof(detail), "%d checks failed", errors);
  report(errors == 0, "DPI entry points", detail);
}

int main(void) {
  test_branch_metric();
  test_soft_output();
  test_exhaustive();
  test_windows();
  test_modulo();
  test_clean();
  test_short();
  test_metrics();
  test_packing();
  test_registers();
  test_dpi();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
