/* Equalizer read: interpolation, FIR, timing loop, ZPS, mark search, FDTS/DF and LMS */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "brd_eq_interp_table.h"
#include "brd_eq_model.h"

#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif

static const double PI = 3.14159265358979323846;
static const int CORDIC_ANGLES[BRD_EQ_CORDIC_STEPS] = {512, 302, 160, 81, 41, 20, 10, 5, 3, 1};

/*
 * Both modes keep every quantity in the units of the fixed-point rules, as
 * a double. Fixed-point values stay integers below 2^53, so the doubles
 * hold them exactly, and the float mode just skips the floors and limits.
 */
typedef struct {
  int fixed;
} arith_t;

static double shift_down(const arith_t *arith, double value, int shift) {
  double scaled = ldexp(value, -shift);

  return arith->fixed ? floor(scaled) : scaled;
}

static double clamp(double value, double low, double high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

static double saturate(const arith_t *arith, double value, int width) {
  double limit = ldexp(1.0, width - 1);

  return arith->fixed ? clamp(value, -limit, limit - 1.0) : value;
}

static int sign(double value) { return value >= 0.0 ? 1 : -1; }

static int sign3(double value) { return value > 0.0 ? 1 : (value < 0.0 ? -1 : 0); }

static double wrap(double value, double modulus) {
  double result = fmod(value, modulus);

  return result < 0.0 ? result + modulus : result;
}

/* Interpolator */
int brd_eq_interp_table_entry(int taps, int phase, int t) {
  return brd_eq_interp_coef(taps, phase, t);
}

double brd_eq_interp_weight(int taps, double mu, int t) {
  double u = (double)t - (double)(taps / 2 - 1) - mu;
  double sinc = fabs(u) < 1e-12 ? 1.0 : sin(PI * u) / (PI * u);

  return sinc * (1.0 + cos(PI * u / ((double)taps / 2.0 + 0.5))) / 2.0;
}

static double interpolate(const brd_eq_cfg_t *cfg, const arith_t *arith, const int16_t *adc,
                          int n_samples, double position) {
  double index = floor(ldexp(position, -BRD_EQ_P_FRAC));
  int n = (int)index;
  double weights[BRD_EQ_INTERP_TAPS_MAX];
  double sum = 0.0;
  double acc = 0.0;
  int t;

  if (arith->fixed) {
    int phase = (int)floor(ldexp(position - ldexp(index, BRD_EQ_P_FRAC), 5 - BRD_EQ_P_FRAC));

    for (t = 0; t < cfg->interp_taps; t++) {
      int k = n - cfg->reach + t;
      int r = (k >= 0 && k < n_samples) ? adc[k] : 0;
      acc += (double)brd_eq_interp_coef(cfg->interp_taps, phase, t) * (double)r;
    }
    return saturate(arith, floor((acc + 16.0) / 32.0), cfg->x_w);
  }

  for (t = 0; t < cfg->interp_taps; t++) {
    weights[t] = brd_eq_interp_weight(cfg->interp_taps, ldexp(position, -BRD_EQ_P_FRAC) - index, t);
    sum += weights[t];
  }
  for (t = 0; t < cfg->interp_taps; t++) {
    int k = n - cfg->reach + t;
    int r = (k >= 0 && k < n_samples) ? adc[k] : 0;
    acc += weights[t] / sum * (double)r;
  }
  return 4.0 * acc;
}

/* Angle of (I, Q) in units of 1/4,096 of a turn */
int brd_eq_cordic(int64_t i_sum, int64_t q_sum) {
  int64_t x = 4 * i_sum;
  int64_t y = 4 * q_sum;
  int64_t z = 0;
  int s;

  if (i_sum < 0 && q_sum >= 0) {
    x = 4 * q_sum;
    y = -4 * i_sum;
    z = 1024;
  } else if (i_sum < 0) {
    x = -4 * q_sum;
    y = 4 * i_sum;
    z = 3072;
  }
  for (s = 0; s < BRD_EQ_CORDIC_STEPS; s++) {
    int64_t x_shift = x >= 0 ? x >> s : -((-x - 1) >> s) - 1;
    int64_t y_shift = y >= 0 ? y >> s : -((-y - 1) >> s) - 1;

    if (y >= 0) {
      x = x + y_shift;
      y = y - x_shift;
      z += CORDIC_ANGLES[s];
    } else {
      x = x - y_shift;
      y = y + x_shift;
      z -= CORDIC_ANGLES[s];
    }
  }
  return (int)(((z % 4096) + 4096) % 4096);
}

static double angle(const arith_t *arith, double i_sum, double q_sum) {
  if (arith->fixed) return (double)brd_eq_cordic((int64_t)i_sum, (int64_t)q_sum);
  return wrap(atan2(q_sum, i_sum) / (2.0 * PI) * 4096.0, 4096.0);
}

/* FDTS/DF of depth 2, y points at y(k) */
int brd_eq_fdts(const double *y, int a1, int a2, const int *target) {
  double best[2] = {INFINITY, INFINITY};
  int path;

  for (path = 0; path < 8; path++) {
    int a0 = (path & 1) ? 1 : -1;
    int b1 = (path & 2) ? 1 : -1;
    int b2 = (path & 4) ? 1 : -1;
    double e0 = y[0] - (double)(target[0] * a0 + target[1] * a1 + target[2] * a2);
    double e1 = y[1] - (double)(target[0] * b1 + target[1] * a0 + target[2] * a1);
    double e2 = y[2] - (double)(target[0] * b2 + target[1] * b1 + target[2] * a0);
    double metric = e0 * e0 + e1 * e1 + e2 * e2;

    if (metric < best[path & 1]) best[path & 1] = metric;
  }
  return best[1] < best[0];
}

void brd_eq_mark_weights(uint32_t pattern, int sm_len, int *weights) {
  int l;

  for (l = 0; l < sm_len; l++) {
    int a0 = ((pattern >> l) & 1u) ? 1 : -1;
    int a1 = l >= 1 ? (((pattern >> (l - 1)) & 1u) ? 1 : -1) : -1;
    int a2 = l >= 2 ? (((pattern >> (l - 2)) & 1u) ? 1 : -1) : -1;
    weights[l] = (a0 + 2 * a1 + a2) / 2;
  }
}

/* Read records */
void brd_eq_read_init(brd_eq_read_t *read) { memset(read, 0, sizeof(*read)); }

void brd_eq_read_free(brd_eq_read_t *read) {
  free(read->out);
  free(read->x);
  free(read->y);
  free(read->decision);
  free(read->position);
  free(read->period);
  free(read->timing_error);
  free(read->mode);
  free(read->last_sample);
  brd_eq_read_init(read);
}

static int reserve(brd_eq_read_t *read, int beats) {
  if (beats <= read->capacity) return 0;
  brd_eq_read_free(read);
  read->x = (double *)calloc((size_t)beats * 8, sizeof(double));
  read->y = (double *)calloc((size_t)beats * 8, sizeof(double));
  read->out = (double *)calloc((size_t)beats * 8 + 8, sizeof(double));
  read->decision = (uint8_t *)calloc((size_t)beats * 8, 1);
  read->position = (double *)calloc((size_t)beats, sizeof(double));
  read->period = (double *)calloc((size_t)beats, sizeof(double));
  read->timing_error = (double *)calloc((size_t)beats, sizeof(double));
  read->mode = (uint8_t *)calloc((size_t)beats, 1);
  read->last_sample = (int *)calloc((size_t)beats, sizeof(int));
  if (!read->x || !read->y || !read->out || !read->decision || !read->position ||
      !read->period || !read->timing_error || !read->mode || !read->last_sample) {
    brd_eq_read_free(read);
    return -1;
  }
  read->capacity = beats;
  return 0;
}

/* Live coefficients */
void brd_eq_live_reset(const brd_eq_cfg_t *cfg, brd_eq_live_t *live) {
  memset(live, 0, sizeof(*live));
  int i;

  for (i = 0; i < cfg->n_taps; i++) live->acc[i] = ldexp((double)brd_eq_coef_reset(cfg, i), BRD_EQ_LMS_FRAC);
}

static void apply_update(const brd_eq_cfg_t *cfg, const arith_t *arith, brd_eq_live_t *live,
                         const brd_eq_update_t *update) {
  double low = -ldexp(1.0, BRD_EQ_ACC_W - 1);
  double high = ldexp(1.0, BRD_EQ_ACC_W - 1) - 1.0;
  int main_tap = cfg->main_tap;
  double common;
  double left;
  double right;
  int i;

  for (i = 0; i < cfg->n_taps; i++) {
    if (i >= main_tap - 1 && i <= main_tap + 1) continue;
    live->acc[i] = clamp(live->acc[i] - shift_down(arith, update->gradient[i] * 16.0, update->mu),
                         low, high);
  }

  /* The neighbours move together or not at all, so their difference holds */
  common = shift_down(arith, update->gradient[main_tap - 1] + update->gradient[main_tap + 1], 1);
  common = shift_down(arith, common * 16.0, update->mu);
  left = live->acc[main_tap - 1] - common;
  right = live->acc[main_tap + 1] - common;
  if (left >= low && left <= high && right >= low && right <= high) {
    live->acc[main_tap - 1] = left;
    live->acc[main_tap + 1] = right;
  }
}

static void coefficients_for_beat(const brd_eq_cfg_t *cfg, const arith_t *arith,
                                  brd_eq_live_t *live, int64_t beat, double *coef) {
  int used = 0;
  int i;

  while (used < live->queued && live->queue[used].beat <= beat - BRD_EQ_D_L) {
    apply_update(cfg, arith, live, &live->queue[used]);
    used++;
  }
  if (used > 0) {
    memmove(live->queue, live->queue + used, (size_t)(live->queued - used) * sizeof(brd_eq_update_t));
    live->queued -= used;
  }
  for (i = 0; i < cfg->n_taps; i++) coef[i] = shift_down(arith, live->acc[i], BRD_EQ_LMS_FRAC);
}

/* Read state */
typedef struct {
  const brd_eq_cfg_t *cfg;
  const brd_eq_params_t *params;
  arith_t arith;
  brd_eq_read_t *read;
  int zps_a;
  int zps_b;
  int jump_beat;   /* M_J */
  int sync_beat;   /* M_S */
  int sync_end;
  int8_t *level;   /* a(k) from k_end - 2 on */
  int decided;     /* decisions made for k up to this */
} run_t;

static double y_at(const run_t *run, int k) { return k < 0 ? 0.0 : run->read->y[k]; }

static double x_at(const run_t *run, int k) { return k < 0 ? 0.0 : run->read->x[k]; }

static int beat_mode(const run_t *run, int m) {
  const brd_eq_read_t *read = run->read;

  if (m < run->jump_beat) return BRD_EQ_MODE_ZPS;
  if (m < run->sync_beat) return BRD_EQ_MODE_ACQ;
  if (read->found) {
    if (m <= read->mark_beat) return BRD_EQ_MODE_SYNC;
    if (m <= (read->k_end + run->cfg->n_bits) / 8) return BRD_EQ_MODE_DATA;
    return BRD_EQ_MODE_DRAIN;
  }
  return m < run->sync_end ? BRD_EQ_MODE_SYNC : BRD_EQ_MODE_DRAIN;
}

static double preamble_error(const run_t *run, int m) {
  int level = run->params->target[1];
  double error = 0.0;
  int j;

  for (j = 0; j < 8; j++) {
    int k = 8 * m + j;
    if (sign(y_at(run, k)) == sign(y_at(run, k - 2))) return 0.0;
  }
  for (j = 0; j < 8; j++) {
    int k = 8 * m + j;
    double d_now = (double)(level * sign(y_at(run, k)));
    double d_before = (double)(level * sign(y_at(run, k - 1)));
    error += y_at(run, k - 1) * d_now - y_at(run, k) * d_before;
  }
  return error;
}

static double ideal(const run_t *run, int k) {
  const int *target = run->params->target;
  const int8_t *a = run->level + (k - run->read->k_end + 2);

  return (double)(target[0] * a[0] + target[1] * a[-1] + target[2] * a[-2]);
}

static void decide(run_t *run, int last_sample) {
  brd_eq_read_t *read = run->read;

  while (run->decided + 3 <= last_sample) {
    int k = run->decided + 1;
    int8_t *a = run->level + (k - read->k_end + 2);
    int bit = brd_eq_fdts(read->y + k, a[-1], a[-2], run->params->target);

    a[0] = (int8_t)(bit ? 1 : -1);
    read->decision[k] = (uint8_t)bit;
    run->decided = k;
  }
}

static int search_mark(run_t *run, int m) {
  const brd_eq_params_t *params = run->params;
  int weights[BRD_EQ_SM_LEN_MAX];
  int o;
  int l;

  brd_eq_mark_weights(params->sync_pattern, params->sm_len, weights);
  for (o = 0; o < 8; o++) {
    double correlation = 0.0;

    for (l = 0; l < params->sm_len; l++)
      correlation += weights[l] * y_at(run, 8 * m + o - params->sm_len + 1 + l);
    if (correlation >= (double)params->sync_thresh) return o;
  }
  return -1;
}

static void start_data(run_t *run, int m, int offset) {
  brd_eq_read_t *read = run->read;
  const brd_eq_params_t *params = run->params;
  int q;

  read->found = 1;
  read->mark_beat = m;
  read->k_end = 8 * m + offset;
  for (q = 0; q < 3; q++) {
    int bit = (int)((params->sync_pattern >> (params->sm_len - 1 - q)) & 1u);
    run->level[2 - q] = (int8_t)(bit ? 1 : -1);
  }
  run->decided = read->k_end;
}

/* Timing error and LMS gradient of DATA beat m, once beat m + 1 is formed */
static void data_beat(run_t *run, brd_eq_live_t *live, int m) {
  const brd_eq_cfg_t *cfg = run->cfg;
  const brd_eq_params_t *params = run->params;
  brd_eq_read_t *read = run->read;
  brd_eq_update_t update;
  double error = 0.0;
  int j;
  int i;

  for (j = 0; j < 8; j++) {
    int k = 8 * m + j;
    error += y_at(run, k - 1) * ideal(run, k) - y_at(run, k) * ideal(run, k - 1);
  }
  read->timing_error[m] = error;

  if (!params->lms_en || 8 * m + 7 > read->k_end + cfg->n_bits) return;
  memset(&update, 0, sizeof(update));
  update.beat = read->first_global + m;
  update.mu = params->lms_mu;
  for (j = 0; j < 8; j++) {
    int k = 8 * m + j;
    int e = sign3(read->y[k] - ideal(run, k));

    for (i = 0; i < cfg->n_taps; i++) update.gradient[i] += e * x_at(run, k - i);
  }
  if (live->queued < BRD_EQ_UPDATE_QUEUE) live->queue[live->queued++] = update;
}

static void finish(run_t *run) {
  const brd_eq_cfg_t *cfg = run->cfg;
  brd_eq_read_t *read = run->read;
  int i;

  memset(read->out, 0, (size_t)(read->capacity * 8 + 8) * sizeof(double));
  if (!read->found) {
    read->data = 0;
    read->out_beats = 1;
    read->last_data = -1;
    return;
  }
  read->data = 8 * read->formed - 1 - read->k_end;
  if (read->data > cfg->n_bits) read->data = cfg->n_bits;
  read->short_read = read->data < cfg->n_bits;
  read->out_beats = read->short_read ? (read->data + 7) / 8 : cfg->n_bits / 8;
  if (read->out_beats < 1) read->out_beats = 1;
  read->last_data = (read->k_end + cfg->n_bits) / 8;
  if (read->last_data > read->formed - 1) read->last_data = read->formed - 1;
  read->final_t = read->period[read->last_data];
  for (i = 0; i < read->data; i++) read->out[i] = read->y[read->k_end + 1 + i];
}

int brd_eq_run(const brd_eq_cfg_t *cfg, const brd_eq_params_t *params, brd_eq_live_t *live,
               int arith_mode, const int16_t *adc, int adc_beats, int length_error, int load,
               const int *load_coef, brd_eq_read_t *read) {
  run_t run;
  int n_samples = 8 * adc_beats;
  int max_beats = n_samples / 7 + 4;
  int gap = 1 << params->zps_gap_log2;
  double f_min = ldexp((double)((1 << BRD_EQ_P_FRAC) - (1 << (BRD_EQ_P_FRAC - 4))), 8);
  double f_max = ldexp((double)((1 << BRD_EQ_P_FRAC) + (1 << (BRD_EQ_P_FRAC - 4))), 8);
  double frequency = ldexp((double)params->freq_init, BRD_EQ_I_FRAC - BRD_EQ_P_FRAC);
  double position = ldexp((double)cfg->reach, BRD_EQ_P_FRAC);
  double zps_sum[2][2] = {{0.0, 0.0}, {0.0, 0.0}};
  double jump_t = 0.0;
  double jump_p = 0.0;
  double coef[BRD_EQ_N_TAPS_MAX];
  int m;
  int i;

  if (reserve(read, max_beats) != 0) return -1;
  run.level = (int8_t *)calloc((size_t)max_beats * 8 + 3, 1);
  if (!run.level) return -1;
  run.cfg = cfg;
  run.params = params;
  run.arith.fixed = arith_mode == BRD_EQ_FIXED;
  run.read = read;
  run.zps_a = params->zps_start;
  run.zps_b = params->zps_start + gap;
  run.jump_beat = params->zps_start + 2 * gap + params->zps_beats / 2;
  run.sync_beat = run.jump_beat + params->acq_beats;
  run.sync_end = run.sync_beat + params->sync_beats;
  run.decided = -1;

  read->adc_beats = adc_beats;
  read->length_error = length_error;
  read->found = 0;
  read->mark_beat = -1;
  read->k_end = -1;
  read->last_data = -1;
  read->short_read = 0;
  read->first_global = live->next_beat;
  memset(read->timing_error, 0, (size_t)max_beats * sizeof(double));
  memset(read->decision, 0, (size_t)max_beats * 8);

  if (load) {
    live->load_carried = 1;
    for (i = 0; i < cfg->n_taps; i++) live->carried[i] = load_coef[i];
  }

  for (m = 0; m < max_beats; m++) {
    int mode = beat_mode(&run, m);
    double period;
    int j;

    /* Loop step into beat m, with the gains of the error's own beat */
    if (m > 0) {
      int acq = m >= BRD_EQ_D_T && beat_mode(&run, m - BRD_EQ_D_T) == BRD_EQ_MODE_ACQ;
      int kp = acq ? params->kp_acq : params->kp_trk;
      int ki = acq ? params->ki_acq : params->ki_trk;
      double u = (mode != BRD_EQ_MODE_ZPS && m >= BRD_EQ_D_T) ? -read->timing_error[m - BRD_EQ_D_T] : 0.0;
      double prop = 0.0;
      double step = 0.0;

      if (kp != BRD_EQ_GAIN_OFF)
        prop = clamp(shift_down(&run.arith, u * 256.0, kp), -ldexp(1.0, 19), ldexp(1.0, 19) - 1.0);
      if (ki != BRD_EQ_GAIN_OFF) step = shift_down(&run.arith, u * 256.0, ki);
      frequency = clamp(frequency + step + (m == run.jump_beat ? jump_t : 0.0), f_min, f_max);
      position = position + 8.0 * read->period[m - 1] + prop + (m == run.jump_beat ? jump_p : 0.0);
    }
    period = shift_down(&run.arith, frequency, BRD_EQ_I_FRAC - BRD_EQ_P_FRAC);
    if (floor(ldexp(position + 7.0 * period, -BRD_EQ_P_FRAC)) + cfg->interp_taps / 2 >
        (double)(n_samples - 1))
      break;
    read->position[m] = position;
    read->period[m] = period;
    read->mode[m] = (uint8_t)mode;
    read->last_sample[m] =
        (int)floor(ldexp(position + 7.0 * period, -BRD_EQ_P_FRAC)) + cfg->interp_taps / 2;

    /* Samples of the beat */
    if (m == 0 && live->load_carried) {
      for (i = 0; i < cfg->n_taps; i++)
        live->acc[i] = ldexp((double)live->carried[i], BRD_EQ_LMS_FRAC);
      live->queued = 0;
      live->load_carried = 0;
    }
    coefficients_for_beat(cfg, &run.arith, live, read->first_global + m, coef);
    for (j = 0; j < 8; j++) {
      int k = 8 * m + j;
      double acc = 0.0;

      read->x[k] = interpolate(cfg, &run.arith, adc, n_samples, position + (double)j * period);
      for (i = 0; i < cfg->n_taps; i++) acc += coef[i] * x_at(&run, k - i);
      if (run.arith.fixed)
        read->y[k] = saturate(&run.arith, floor(ldexp(acc + ldexp(1.0, cfg->fir_shift - 1), -cfg->fir_shift)), cfg->out_w);
      else
        read->y[k] = ldexp(acc, -cfg->fir_shift);
    }

    /* Zero-phase start */
    for (i = 0; i < 2; i++) {
      int first = i ? run.zps_b : run.zps_a;
      const double *y = read->y + 8 * m;

      if (m < first || m >= first + params->zps_beats) continue;
      zps_sum[i][0] += y[0] - y[2] + y[4] - y[6];
      zps_sum[i][1] += y[3] - y[1] + y[7] - y[5];
    }
    if (m == run.zps_b + params->zps_beats - 1) {
      double theta_a = angle(&run.arith, zps_sum[0][0], zps_sum[0][1]);
      double theta_b = angle(&run.arith, zps_sum[1][0], zps_sum[1][1]);

      read->zps_delta = wrap(theta_b - theta_a + 2048.0, 4096.0) - 2048.0;
      read->zps_phase = wrap(wrap(theta_b + read->zps_delta, 4096.0), 1024.0) - 512.0;
      jump_t = -read->zps_delta * ldexp(1.0, 15 - params->zps_gap_log2);
      jump_p = -read->zps_phase * 1024.0;
    }

    /* Decisions, errors and the mark */
    if (mode == BRD_EQ_MODE_ACQ || mode == BRD_EQ_MODE_SYNC)
      read->timing_error[m] = preamble_error(&run, m);
    if (mode == BRD_EQ_MODE_SYNC) {
      int offset = search_mark(&run, m);
      if (offset >= 0) start_data(&run, m, offset);
    }
    if (read->found && (m == read->mark_beat || mode == BRD_EQ_MODE_DATA)) {
      memcpy(read->coef_used, coef, sizeof(coef));
    }
    if (read->found) decide(&run, 8 * m + 7);
    if (m >= 1 && read->mode[m - 1] == BRD_EQ_MODE_DATA) data_beat(&run, live, m - 1);
  }

  read->formed = m;
  live->next_beat += m;
  finish(&run);
  free(run.level);
  return 0;
}
