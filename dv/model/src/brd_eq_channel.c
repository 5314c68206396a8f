/* Continuous-time read-back channel, ADC, ideal front end and MMSE FIR */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "brd_eq_model.h"

#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif

static const double PI = 3.14159265358979323846;
static const double LN10 = 2.30258509299404568402;
static const double TARGET_SHAPE[3] = {0.25, 0.5, 0.25};

/* Transitions further than this from a sample count as complete or not begun */
#define REACH_BITS 64

/* Configuration */
void brd_eq_channel_default(brd_eq_channel_t *channel, const brd_eq_cfg_t *cfg, double t,
                            double snr_db) {
  memset(channel, 0, sizeof(*channel));
  channel->adc_w = cfg->adc_w;
  channel->t = t;
  channel->pw50 = 2.0;
  channel->snr_db = snr_db;
  channel->jitter_share = 0.5;
  channel->gain = 0.625 * (double)(1 << (cfg->adc_w - 1));
  channel->gate = -1;
  channel->preamble_bits = 2048;
  channel->mark_pattern = 0xD3638F33u;
  channel->mark_len = 32;
  channel->mark = 1;
  channel->data_bits = cfg->n_bits;
  channel->tail_bits = 64;
  channel->truncate_beats = 0;
}

/* Step of one transition, from 0 to 2, and its slope */
static double step(double pw50, double t) { return 1.0 + 2.0 / PI * atan(2.0 * t / pw50); }

static double slope(double pw50, double t) {
  double r = 2.0 * t / pw50;

  return 4.0 / (PI * pw50) / (1.0 + r * r);
}

static double target_energy(const brd_eq_channel_t *channel) {
  double energy = 0.0;
  int i;

  for (i = 0; i < 3; i++) energy += channel->gain * TARGET_SHAPE[i] * channel->gain * TARGET_SHAPE[i];
  return energy;
}

double brd_eq_noise_power(const brd_eq_channel_t *channel) {
  return target_energy(channel) / brd_exp(channel->snr_db / 10.0 * LN10);
}

double brd_eq_white_sigma(const brd_eq_channel_t *channel) {
  return sqrt((1.0 - channel->jitter_share) * brd_eq_noise_power(channel));
}

/* A transition every other bit, each moving the samples by s g'(t) times the gain */
double brd_eq_jitter_sigma(const brd_eq_channel_t *channel) {
  double energy = 0.0;
  int n;

  for (n = -REACH_BITS; n < REACH_BITS; n++) {
    double g = channel->gain * slope(channel->pw50, (double)n + 0.5);
    energy += g * g;
  }
  return sqrt(channel->jitter_share * brd_eq_noise_power(channel) / (0.5 * energy));
}

/* Transitions of the written bits, with the count before each bit for a window lookup */
typedef struct {
  int *before;      /* transitions ahead of bit b, for b up to n */
  double *position;  /* bit index of each transition */
  double *sign;
  double *jitter;
} transitions_t;

static void transitions_free(transitions_t *list) {
  free(list->before);
  free(list->position);
  free(list->sign);
  free(list->jitter);
}

static int transitions_find(const uint8_t *bits, const double *jitter, int n, transitions_t *list) {
  int count = 0;
  int i;

  list->before = (int *)malloc((size_t)(n + 1) * sizeof(int));
  list->position = (double *)malloc((size_t)(n + 1) * sizeof(double));
  list->sign = (double *)malloc((size_t)(n + 1) * sizeof(double));
  list->jitter = (double *)malloc((size_t)(n + 1) * sizeof(double));
  if (!list->before || !list->position || !list->sign || !list->jitter) {
    transitions_free(list);
    return -1;
  }
  for (i = 0; i < n; i++) {
    int before = i == 0 ? 0 : bits[i - 1];

    list->before[i] = count;
    if (bits[i] == before) continue;
    list->position[count] = (double)i;
    list->sign[count] = bits[i] ? 1.0 : -1.0;
    list->jitter[count] = jitter[i];
    count++;
  }
  list->before[n] = count;
  return 0;
}

/* Transitions in reach of time t, from low up to high in the list, and the level ahead of them */
static double reach(const uint8_t *bits, const transitions_t *list, int n, double t, int *low,
                    int *high) {
  int centre = (int)floor(t);
  int first = centre - REACH_BITS;
  int last = centre + REACH_BITS;

  if (first < 0) first = 0;
  if (last > n - 1) last = n - 1;

  /* Past the reach of the last bit the level holds, rather than reading beyond the bits */
  if (first > last) {
    *low = 0;
    *high = 0;
    return bits[n - 1] ? 1.0 : -1.0;
  }
  *low = list->before[first];
  *high = list->before[last + 1];
  return first == 0 ? -1.0 : (bits[first - 1] ? 1.0 : -1.0);
}

/* Read-back level at time t in bit periods, before the gain. The terms are added in bit
   order and with the same rounding as a sum over every bit in reach, skipping the bits
   without a transition. */
static double readback(const brd_eq_channel_t *channel, const uint8_t *bits,
                       const transitions_t *list, int n, double t) {
  int low;
  int high;
  double level = reach(bits, list, n, t, &low, &high);
  int j;

  for (j = low; j < high; j++)
    level += list->sign[j] * step(channel->pw50, t - list->position[j] - list->jitter[j]);
  return level;
}

static int16_t convert(const brd_eq_channel_t *channel, double value) {
  double low = -(double)(1 << (channel->adc_w - 1));
  double high = (double)(1 << (channel->adc_w - 1)) - 1.0;
  double rounded = floor(value + 0.5);

  if (rounded < low) rounded = low;
  if (rounded > high) rounded = high;
  return (int16_t)rounded;
}

/* A faster read-back sum from a table of the step, a cubic Hermite piece for each 1/128 of a
   bit, built from the exact step and slope at the knots. Its error is at most h^4/384 times
   the largest fourth derivative, (2/pi) (2/PW50)^4 4.67, about 3e-11 a term at PW50 = 2. */
#define TABLE_STEPS 128
#define TABLE_REACH (REACH_BITS + 4)
#define ROUND_GUARD 1e-4

typedef struct {
  int used;
  double origin;
  int pieces;
  double (*piece)[4];
} step_table_t;

static void step_table_free(step_table_t *table) { free(table->piece); }

static int step_table_build(const brd_eq_channel_t *channel, step_table_t *table) {
  double h = 1.0 / TABLE_STEPS;
  double c = 2.0 / channel->pw50;
  double term_bound = pow(h, 4) / 384.0 * (2.0 / PI) * pow(c, 4) * 4.67;
  double right;
  double right_slope;
  int i;

  memset(table, 0, sizeof(*table));
  if ((2 * REACH_BITS + 1) * term_bound * channel->gain > ROUND_GUARD / 16.0) return 0;
  table->origin = -(double)TABLE_REACH;
  table->pieces = 2 * TABLE_REACH * TABLE_STEPS;
  table->piece = (double(*)[4])malloc((size_t)table->pieces * sizeof(*table->piece));
  if (!table->piece) return -1;
  right = step(channel->pw50, table->origin);
  right_slope = h * slope(channel->pw50, table->origin);
  for (i = 0; i < table->pieces; i++) {
    double u = table->origin + (double)(i + 1) * h;
    double left = right;
    double left_slope = right_slope;
    double rise;

    right = step(channel->pw50, u);
    right_slope = h * slope(channel->pw50, u);
    rise = right - left;
    table->piece[i][0] = left;
    table->piece[i][1] = left_slope;
    table->piece[i][2] = 3.0 * rise - 2.0 * left_slope - right_slope;
    table->piece[i][3] = left_slope + right_slope - 2.0 * rise;
  }
  table->used = 1;
  return 0;
}

/* Level from the table, or NAN when a term lies outside it */
static double readback_fast(const step_table_t *table, const uint8_t *bits,
                            const transitions_t *list, int n, double t) {
  int low;
  int high;
  double level = reach(bits, list, n, t, &low, &high);
  int j;

  for (j = low; j < high; j++) {
    double x = (t - list->position[j] - list->jitter[j] - table->origin) * TABLE_STEPS;
    const double *piece;
    double s;
    int i;

    if (!(x >= 0.0 && x < (double)table->pieces)) return NAN;
    i = (int)x;
    s = x - (double)i;
    piece = table->piece[i];
    level += list->sign[j] * (piece[0] + s * (piece[1] + s * (piece[2] + s * piece[3])));
  }
  return level;
}

/* ADC code of a read-back level plus noise. The table sum is well within ROUND_GUARD of the
   exact one, so it decides the code unless the value lies within ROUND_GUARD of a rounding
   step, and there the exact sum decides. The codes are those of the exact sum. */
static int16_t sample_code(const brd_eq_channel_t *channel, const step_table_t *table,
                           const uint8_t *bits, const transitions_t *list, int n, double t,
                           double noise) {
  double level = table->used ? readback_fast(table, bits, list, n, t) : NAN;
  double value = channel->gain * level + noise;
  double above = value + 0.5 - floor(value + 0.5);

  if (isnan(level) || above < ROUND_GUARD || above > 1.0 - ROUND_GUARD)
    value = channel->gain * readback(channel, bits, list, n, t) + noise;
  return convert(channel, value);
}

/* Written bits of the default format */
static void write_bits(const brd_eq_channel_t *channel, brd_rng_t *rng, uint8_t *bits) {
  int n = 0;
  int i;

  for (i = 0; i < channel->preamble_bits; i++)
    bits[n++] = (uint8_t)((((i - channel->preamble_bits) % 4) + 4) % 4 < 2);
  for (i = 0; i < channel->mark_len; i++) {
    if (channel->mark)
      bits[n++] = (uint8_t)((channel->mark_pattern >> i) & 1u);
    else
      bits[n++] = (uint8_t)((((i - channel->preamble_bits) % 4) + 4) % 4 < 2);
  }
  for (i = 0; i < channel->data_bits + channel->tail_bits; i++) {
    if (channel->data && i < channel->data_bits)
      bits[n++] = channel->data[i];
    else
      bits[n++] = (uint8_t)(brd_rng_next(rng) >> 63);
  }
}

/* Sampling time of ADC sample k (or a fraction of one), in bit periods */
double brd_eq_channel_time(const brd_eq_channel_t *channel, double start, double sample) {
  double after = sample - (double)channel->step_sample;
  double t_after = channel->step_t > 0.0 ? channel->step_t : channel->t;

  if (channel->step_sample <= 0 || after < 0.0) return start + sample / channel->t;
  return start + (double)channel->step_sample / channel->t + channel->step_phase + after / t_after;
}

void brd_eq_channel_free(brd_eq_channel_read_t *out) {
  free(out->bits);
  free(out->adc);
  memset(out, 0, sizeof(*out));
}

int brd_eq_channel_run(const brd_eq_channel_t *channel, brd_rng_t *rng,
                       brd_eq_channel_read_t *out) {
  int written = channel->preamble_bits + channel->mark_len + channel->data_bits + channel->tail_bits;
  double white_sigma = brd_eq_white_sigma(channel);
  double jitter_sigma = brd_eq_jitter_sigma(channel);
  double *jitter;
  transitions_t list;
  step_table_t table;
  double start;
  int n_samples;
  int k;

  brd_eq_channel_free(out);
  out->written = written;
  out->data_start = channel->preamble_bits + channel->mark_len;
  out->bits = (uint8_t *)calloc((size_t)written, 1);
  jitter = (double *)calloc((size_t)written, sizeof(double));
  if (!out->bits || !jitter) {
    free(jitter);
    return -1;
  }
  write_bits(channel, rng, out->bits);

  /* Gate and sampling phase */
  out->phase = brd_rng_uniform(rng);
  start = (double)(channel->gate >= 0 ? channel->gate : (int)(brd_rng_next(rng) >> 56)) + out->phase;
  for (k = 0; k < written; k++) jitter[k] = jitter_sigma * brd_rng_gauss(rng);

  n_samples = (int)floor(((double)written - start) * channel->t) + 1;
  out->adc_beats = n_samples / 8;
  if (channel->truncate_beats > 0 && channel->truncate_beats < out->adc_beats)
    out->adc_beats = channel->truncate_beats;
  out->adc = (int16_t *)calloc((size_t)out->adc_beats * 8 + 1, sizeof(int16_t));
  if (!out->adc || transitions_find(out->bits, jitter, written, &list) != 0) {
    free(jitter);
    return -1;
  }
  free(jitter);
  memset(&table, 0, sizeof(table));
  if (!channel->noise_only && step_table_build(channel, &table) != 0) {
    transitions_free(&list);
    return -1;
  }
  out->phase = start;
  for (k = 0; k < 8 * out->adc_beats; k++) {
    double noise = white_sigma * brd_rng_gauss(rng);

    /* The ideal front end takes only the bits, but its stream must move on as for a read */
    if (channel->noise_only) continue;
    out->adc[k] = sample_code(channel, &table, out->bits, &list, written,
                              brd_eq_channel_time(channel, start, (double)k), noise);
  }
  step_table_free(&table);
  transitions_free(&list);
  return 0;
}

/* Ideal front end: ADC samples at the bit centres */
void brd_eq_ideal_samples(const brd_eq_channel_t *channel, const uint8_t *bits, int n,
                          brd_rng_t *rng, double *samples) {
  double white_sigma = brd_eq_white_sigma(channel);
  double jitter_sigma = brd_eq_jitter_sigma(channel);
  double *jitter = (double *)calloc((size_t)n, sizeof(double));
  transitions_t list;
  step_table_t table;
  int k;

  if (!jitter) return;
  for (k = 0; k < n; k++) jitter[k] = jitter_sigma * brd_rng_gauss(rng);
  if (transitions_find(bits, jitter, n, &list) != 0) {
    free(jitter);
    return;
  }
  free(jitter);
  if (step_table_build(channel, &table) != 0) {
    transitions_free(&list);
    return;
  }
  for (k = 0; k < n; k++)
    samples[k] = (double)sample_code(channel, &table, bits, &list, n, (double)k + 0.5,
                                     white_sigma * brd_rng_gauss(rng));
  step_table_free(&table);
  transitions_free(&list);
}

double brd_eq_ideal_value(const int *target, const uint8_t *bits, int k) {
  int a0 = k >= 0 && bits[k] ? 1 : -1;
  int a1 = k >= 1 && bits[k - 1] ? 1 : -1;
  int a2 = k >= 2 && bits[k - 2] ? 1 : -1;

  return (double)(target[0] * a0 + target[1] * a1 + target[2] * a2);
}

/* Sample that tap i of the FIR sees for output k: the main tap sits on bit k - 1 */
static double tap_input(const brd_eq_cfg_t *cfg, const double *samples, int n, int k, int i) {
  int index = k - 1 + cfg->main_tap - i;

  return (index >= 0 && index < n) ? samples[index] : 0.0;
}

void brd_eq_ideal_output(const brd_eq_cfg_t *cfg, const double *coef, const double *samples,
                         int n, double *y) {
  int k;
  int i;

  for (k = 0; k < n; k++) {
    double acc = 0.0;
    for (i = 0; i < cfg->n_taps; i++) acc += coef[i] * 4.0 * tap_input(cfg, samples, n, k, i);
    y[k] = ldexp(acc, -cfg->fir_shift);
  }
}

/* Least squares in COEF units */
int brd_eq_mmse_train(const brd_eq_cfg_t *cfg, const brd_eq_channel_t *channel,
                      const int *target, brd_rng_t *rng, int train_bits, double *coef) {
  int taps = cfg->n_taps;
  double matrix[BRD_EQ_N_TAPS_MAX][BRD_EQ_N_TAPS_MAX + 1];
  double scale = ldexp(4.0, -cfg->fir_shift);
  uint8_t *bits = (uint8_t *)malloc((size_t)train_bits);
  double *samples = (double *)malloc((size_t)train_bits * sizeof(double));
  int row;
  int col;
  int k;

  if (!bits || !samples) {
    free(bits);
    free(samples);
    return -1;
  }
  for (k = 0; k < train_bits; k++) bits[k] = (uint8_t)(brd_rng_next(rng) >> 63);
  brd_eq_ideal_samples(channel, bits, train_bits, rng, samples);

  memset(matrix, 0, sizeof(matrix));
  for (k = 2 * REACH_BITS; k < train_bits - 2 * REACH_BITS; k++) {
    double wanted = brd_eq_ideal_value(target, bits, k);
    for (row = 0; row < taps; row++) {
      double z_row = scale * tap_input(cfg, samples, train_bits, k, row);
      for (col = 0; col < taps; col++)
        matrix[row][col] += z_row * scale * tap_input(cfg, samples, train_bits, k, col);
      matrix[row][taps] += z_row * wanted;
    }
  }
  free(bits);
  free(samples);

  /* Gaussian elimination with partial pivoting */
  for (col = 0; col < taps; col++) {
    int pivot = col;
    for (row = col + 1; row < taps; row++)
      if (fabs(matrix[row][col]) > fabs(matrix[pivot][col])) pivot = row;
    if (fabs(matrix[pivot][col]) < 1e-12) return -1;
    if (pivot != col) {
      double swap[BRD_EQ_N_TAPS_MAX + 1];
      memcpy(swap, matrix[col], sizeof(swap));
      memcpy(matrix[col], matrix[pivot], sizeof(swap));
      memcpy(matrix[pivot], swap, sizeof(swap));
    }
    for (row = 0; row < taps; row++) {
      double factor;
      int c;
      if (row == col) continue;
      factor = matrix[row][col] / matrix[col][col];
      for (c = col; c <= taps; c++) matrix[row][c] -= factor * matrix[col][c];
    }
  }
  for (row = 0; row < taps; row++) coef[row] = matrix[row][taps] / matrix[row][row];
  return 0;
}

int brd_eq_mmse_coef(const brd_eq_cfg_t *cfg, double pw50, double snr_db, double jitter_share,
                     int *coef) {
  brd_eq_channel_t channel;
  brd_eq_params_t params;
  double exact[BRD_EQ_N_TAPS_MAX];
  double limit = (double)(1 << (BRD_EQ_COEF_W - 1));
  brd_rng_t rng;
  int i;

  brd_eq_channel_default(&channel, cfg, 1.0, snr_db);
  channel.pw50 = pw50;
  channel.jitter_share = jitter_share;
  brd_eq_params_default(cfg, &params);
  brd_rng_seed(&rng, 1, 0xE0AA);
  if (brd_eq_mmse_train(cfg, &channel, params.target, &rng, 1 << 16, exact) != 0) return -1;
  for (i = 0; i < cfg->n_taps; i++) {
    double rounded = floor(exact[i] + 0.5);
    if (rounded < -limit) rounded = -limit;
    if (rounded > limit - 1.0) rounded = limit - 1.0;
    coef[i] = (int)rounded;
  }
  return 0;
}
