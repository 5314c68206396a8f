/* Study driver of the equalizer: error rates through the detector and decoder, word lengths and loop steps */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"
#include "brd_eq_model.h"

#define STREAM_READ 0xE05D0000ull
#define STREAM_TRAIN 0xE07A0000ull
#define TRAIN_READS 8
#define ALIGN_BITS 1024

enum { CHAIN_FIXED = 0, CHAIN_FLOAT = 1, CHAIN_IDEAL = 2 };
enum { TASK_FER = 0, TASK_WORDLENGTH = 1, TASK_STEP = 2, TASK_LOCK = 3, TASK_COEF = 4 };

static const char *chain_names[] = {"fixed", "float", "ideal"};
static const char *task_names[] = {"fer", "wordlength", "step", "lock", "coef"};

typedef struct {
  int task;
  int chain;
  const char *code_path;
  double snr_db;
  double pw50;
  double offset_max; /* percent */
  int sectors;
  uint64_t seed;
  int threads;
  int decode;
  int out_w;
  int coef_w;
  int unity_coef;
  int n_taps;
  int given;
  int coef[BRD_EQ_N_TAPS_MAX];
  uint32_t loop_gain;
  uint32_t zps;
  uint32_t mode;
  int sync_thresh;
  int preamble_bits;
  double step_phase; /* bit periods */
  double step_rate;  /* percent */
  int step_beat;     /* DATA beats before the step */
} options_t;

typedef struct {
  const options_t *options;
  brd_eq_cfg_t cfg;
  brd_eq_params_t params;
  int coef[BRD_EQ_N_TAPS_MAX];     /* COEF_LOAD set at COEF_W */
  double exact[BRD_EQ_N_TAPS_MAX]; /* unrounded MMSE set at COEF_W */
  brd_code_t code;
  brd_det_cfg_t det_cfg;
  brd_det_params_t det_params;
  brd_det_float_params_t det_fparams;
  int trained_reads;
} setup_t;

typedef struct {
  int found;
  int wrong_bit;
  int slipped;
  int fdts_errors;
  int viterbi_errors;
  int det_bit_errors;
  int failed;
  int iterations;
  int compared;
  int mark_differs;
  double abs_error;
  double square_error;
  double max_error;
} outcome_t;

typedef struct {
  const setup_t *setup;
  outcome_t *outcomes;
  int next;
  pthread_mutex_t lock;
} job_t;

/* Front end of one read: channel, equalizer or ideal sampler */
typedef struct {
  brd_eq_channel_t channel;
  brd_eq_channel_read_t written;
  brd_eq_read_t read;
  brd_eq_read_t reference;
  double *ideal_in;
  double *ideal_out;
  int capacity;
} front_t;

static void fail(const char *text) {
  fprintf(stderr, "brd_eq_study: %s\n", text);
  exit(2);
}

static void setup_equalizer(const options_t *options, setup_t *setup) {
  brd_eq_channel_t channel;
  brd_eq_regs_t regs;
  brd_rng_t rng;
  double scale = ldexp(1.0, options->coef_w - BRD_EQ_COEF_W);
  double limit = ldexp(1.0, options->coef_w - 1);
  int i;

  if (brd_eq_cfg_set(&setup->cfg, 7, options->out_w, options->n_taps, 6, 36480) != 0)
    fail("equalizer configuration refused");

  brd_eq_regs_reset(&setup->cfg, &regs);
  if (options->loop_gain) regs.loop_gain = options->loop_gain;
  if (options->zps) regs.zps = options->zps;
  if (options->mode) regs.mode = options->mode;
  if (options->sync_thresh)
    regs.sync_ctrl = (regs.sync_ctrl & 0xFFFFu) | (uint32_t)options->sync_thresh << 16;
  brd_eq_regs_params(&regs, &setup->params);

  /* MMSE set at COEF_W 10 */
  brd_eq_channel_default(&channel, &setup->cfg, 1.0, options->snr_db);
  channel.pw50 = options->pw50;
  brd_rng_seed(&rng, 1, 0xE0AA);
  if (brd_eq_mmse_train(&setup->cfg, &channel, setup->params.target, &rng, 1 << 16,
                        setup->exact) != 0)
    fail("MMSE training failed");

  /* Another COEF_W keeps the binary point two bits below the top, so the FIR shift follows it */
  setup->cfg.fir_shift += options->coef_w - BRD_EQ_COEF_W;
  for (i = 0; i < setup->cfg.n_taps; i++) {
    double rounded;

    setup->exact[i] *= scale;
    rounded = floor(setup->exact[i] + 0.5);
    if (options->unity_coef) rounded = i == setup->cfg.main_tap ? 256.0 * scale : 0.0;
    if (options->given) rounded = options->coef[i];
    if (rounded < -limit) rounded = -limit;
    if (rounded > limit - 1.0) rounded = limit - 1.0;
    setup->coef[i] = (int)rounded;
  }
}

static void front_free(front_t *front) {
  brd_eq_channel_free(&front->written);
  brd_eq_read_free(&front->read);
  brd_eq_read_free(&front->reference);
  free(front->ideal_in);
  free(front->ideal_out);
}

static void write_read(const setup_t *setup, int chain, front_t *front, const uint8_t *data,
                       double t, brd_rng_t *rng) {
  const options_t *options = setup->options;

  brd_eq_channel_default(&front->channel, &setup->cfg, t, options->snr_db);
  front->channel.pw50 = options->pw50;
  front->channel.data = data;
  front->channel.preamble_bits = options->preamble_bits;
  front->channel.noise_only = chain == CHAIN_IDEAL;
  if (brd_eq_channel_run(&front->channel, rng, &front->written) != 0) fail("channel failed");
}

/* Equalizer run from a fresh start, either with the COEF_LOAD set or the unrounded one */
static void equalize(const setup_t *setup, const front_t *front, int arith, int exact,
                     brd_eq_read_t *read) {
  brd_eq_live_t live;
  int i;

  brd_eq_live_reset(&setup->cfg, &live);
  if (exact)
    for (i = 0; i < setup->cfg.n_taps; i++)
      live.acc[i] = ldexp(setup->exact[i], BRD_EQ_LMS_FRAC);
  if (brd_eq_run(&setup->cfg, &setup->params, &live, arith, front->written.adc,
                 front->written.adc_beats, 0, !exact, setup->coef, read) != 0)
    fail("equalizer run failed");
}

/* Data samples of the chain, or NULL for a sync miss */
static const double *front_samples(const setup_t *setup, int chain, front_t *front,
                                   brd_rng_t *rng) {
  int written = front->written.written;

  if (chain != CHAIN_IDEAL) {
    equalize(setup, front, chain == CHAIN_FLOAT ? BRD_EQ_FLOAT : BRD_EQ_FIXED, 0, &front->read);
    return front->read.found ? front->read.out : NULL;
  }

  if (front->capacity < written) {
    free(front->ideal_in);
    free(front->ideal_out);
    front->ideal_in = (double *)malloc((size_t)written * sizeof(double));
    front->ideal_out = (double *)malloc((size_t)written * sizeof(double));
    if (!front->ideal_in || !front->ideal_out) fail("out of memory");
    front->capacity = written;
  }
  brd_eq_ideal_samples(&front->channel, front->written.bits, written, rng, front->ideal_in);
  brd_eq_ideal_output(&setup->cfg, setup->exact, front->ideal_in, written, front->ideal_out);
  return front->ideal_out + front->written.data_start;
}

static int16_t to_sample(double value, int width) {
  double limit = ldexp(1.0, width - 1);
  double rounded = floor(value + 0.5);

  if (rounded < -limit) rounded = -limit;
  if (rounded > limit - 1.0) rounded = limit - 1.0;
  return (int16_t)rounded;
}

/* FDTS/DF decisions of the data, from the two written bits before it */
static void fdts_decide(const setup_t *setup, const double *y, int n, const uint8_t *data,
                        uint8_t *decision) {
  int before = data[-1] ? 1 : -1;
  int older = data[-2] ? 1 : -1;
  int k;

  for (k = 0; k < n; k++) {
    int bit = brd_eq_fdts(y + k, before, older, setup->params.target);
    decision[k] = (uint8_t)bit;
    older = before;
    before = bit ? 1 : -1;
  }
}

/* Four-state Viterbi on the target, its state the two bits before */
static int viterbi_errors(const setup_t *setup, const double *y, int n, const uint8_t *data) {
  const int *target = setup->params.target;
  uint8_t *from = (uint8_t *)malloc((size_t)n * 4);
  double metric[4] = {INFINITY, INFINITY, INFINITY, INFINITY};
  int errors = 0;
  int state;
  int k;

  if (!from) fail("out of memory");
  metric[(data[-1] ? 1 : 0) | (data[-2] ? 2 : 0)] = 0.0;
  for (k = 0; k < n; k++) {
    double next[4] = {INFINITY, INFINITY, INFINITY, INFINITY};

    for (state = 0; state < 4; state++) {
      int before = (state & 1) ? 1 : -1;
      int older = (state & 2) ? 1 : -1;
      int bit;

      for (bit = 0; bit < 2; bit++) {
        double error = y[k] - (double)(target[0] * (2 * bit - 1) + target[1] * before +
                                       target[2] * older);
        double total = metric[state] + error * error;
        int to = bit | (state & 1) << 1;

        if (total < next[to]) {
          next[to] = total;
          from[(size_t)k * 4 + (size_t)to] = (uint8_t)state;
        }
      }
    }
    memcpy(metric, next, sizeof(metric));
  }

  state = 0;
  for (k = 1; k < 4; k++)
    if (metric[k] < metric[state]) state = k;
  for (k = n - 1; k >= 0; k--) {
    errors += (state & 1) != data[k];
    state = from[(size_t)k * 4 + (size_t)state];
  }
  free(from);
  return errors;
}

static int shift_errors(const uint8_t *decision, const uint8_t *data, int first, int last,
                        int shift) {
  int errors = 0;
  int i;

  for (i = first; i < last; i++) errors += decision[i] != data[i + shift];
  return errors;
}

/* Decisions over bits first to last fit the data better than at a shift of one or two bits */
static int aligned(const uint8_t *decision, const uint8_t *data, int first, int last) {
  int centre = shift_errors(decision, data, first, last, 0);
  int shift;

  for (shift = -2; shift <= 2; shift++)
    if (shift != 0 && shift_errors(decision, data, first, last, shift) <= centre) return 0;
  return 1;
}

/* Detector training on equalized samples */
typedef struct {
  double count[BRD_DET_PATTERNS];
  double sum[BRD_DET_PATTERNS][BRD_DET_TAPS];
  double set_count[BRD_DET_SETS];
  double product[BRD_DET_SETS][BRD_DET_TAPS][BRD_DET_TAPS];
} train_sums_t;

static int pattern(const uint8_t *data, int k) {
  return data[k] << 4 | data[k - 1] << 3 | data[k - 2] << 2 | data[k - 3] << 1 | data[k - 4];
}

static void train_means(train_sums_t *sums, const int16_t *samples, const uint8_t *data, int n) {
  int k;
  int i;

  for (k = 4; k < n; k++) {
    int p = pattern(data, k);
    sums->count[p] += 1.0;
    for (i = 0; i < BRD_DET_TAPS; i++) sums->sum[p][i] += samples[k - i];
  }
}

static void train_noise(train_sums_t *sums, const brd_det_float_params_t *fparams,
                        const int16_t *samples, const uint8_t *data, int n) {
  int k;
  int i;
  int j;

  for (k = 4; k < n; k++) {
    int p = pattern(data, k);
    int set = p >> 2;
    double noise[BRD_DET_TAPS];

    for (i = 0; i < BRD_DET_TAPS; i++) noise[i] = samples[k - i] - fparams->mu[p][i];
    sums->set_count[set] += 1.0;
    for (i = 0; i < BRD_DET_TAPS; i++)
      for (j = 0; j < BRD_DET_TAPS; j++) sums->product[set][i][j] += noise[i] * noise[j];
  }
}

/* Second-order predictor of each set's noise, the detector training's own form */
static void train_finish(const train_sums_t *sums, brd_det_float_params_t *fparams) {
  double smallest = 0.0;
  int set;

  for (set = 0; set < BRD_DET_SETS; set++) {
    double r[BRD_DET_TAPS][BRD_DET_TAPS];
    double det;
    double w1 = 0.0;
    double w2 = 0.0;
    double power;
    int i;
    int j;

    for (i = 0; i < BRD_DET_TAPS; i++)
      for (j = 0; j < BRD_DET_TAPS; j++)
        r[i][j] = sums->set_count[set] > 0.0 ? sums->product[set][i][j] / sums->set_count[set] : 0.0;
    for (i = 0; i < BRD_DET_TAPS; i++) r[i][i] += 1.0 / 12.0;

    det = r[1][1] * r[2][2] - r[1][2] * r[1][2];
    if (det > 1e-12 * r[1][1] * r[2][2]) {
      w1 = (r[0][1] * r[2][2] - r[0][2] * r[1][2]) / det;
      w2 = (r[0][2] * r[1][1] - r[0][1] * r[1][2]) / det;
    } else {
      w1 = r[0][1] / r[1][1];
    }
    power = r[0][0] - 2.0 * (w1 * r[0][1] + w2 * r[0][2]) +
            w1 * w1 * r[1][1] + 2.0 * w1 * w2 * r[1][2] + w2 * w2 * r[2][2];
    if (power < 1.0 / 12.0) power = 1.0 / 12.0;
    fparams->sigma[set] = sqrt(power);
    fparams->whiten[set][0] = 1.0 / fparams->sigma[set];
    fparams->whiten[set][1] = -w1 / fparams->sigma[set];
    fparams->whiten[set][2] = -w2 / fparams->sigma[set];
    if (set == 0 || brd_log(fparams->sigma[set]) < smallest) smallest = brd_log(fparams->sigma[set]);
  }
  for (set = 0; set < BRD_DET_SETS; set++)
    fparams->bias[set] = brd_log(fparams->sigma[set]) - smallest;
  fparams->scale = 1.0;
}

static void train_detector(setup_t *setup, int chain) {
  const options_t *options = setup->options;
  int n = setup->cfg.n_bits;
  int16_t *samples[TRAIN_READS];
  uint8_t *data[TRAIN_READS];
  train_sums_t *sums = (train_sums_t *)calloc(1, sizeof(train_sums_t));
  brd_det_train_opts_t opts;
  front_t front;
  int read;
  int p;
  int i;

  if (!sums) fail("out of memory");
  memset(&front, 0, sizeof(front));
  setup->trained_reads = 0;
  for (read = 0; read < TRAIN_READS; read++) {
    brd_rng_t rng;
    const double *y;
    const uint8_t *written;

    brd_rng_seed(&rng, options->seed, STREAM_TRAIN + (uint64_t)read);
    write_read(setup, chain, &front, NULL,
               1.0 + options->offset_max / 100.0 * (2.0 * brd_rng_uniform(&rng) - 1.0), &rng);
    y = front_samples(setup, chain, &front, &rng);
    samples[read] = NULL;
    data[read] = NULL;
    if (!y) continue;
    written = front.written.bits + front.written.data_start;
    samples[read] = (int16_t *)malloc((size_t)n * sizeof(int16_t));
    data[read] = (uint8_t *)malloc((size_t)n + 4);
    if (!samples[read] || !data[read]) fail("out of memory");
    for (i = 0; i < n; i++) samples[read][i] = to_sample(y[i], setup->cfg.out_w);
    memcpy(data[read], written - 4, (size_t)n + 4);

    /* A read locked at the wrong bit or slipped would train on the wrong patterns */
    {
      uint8_t *decision = (uint8_t *)malloc((size_t)n);
      int good;
      if (!decision) fail("out of memory");
      fdts_decide(setup, y, n - 2, written, decision);
      good = aligned(decision, written, 2, ALIGN_BITS) &&
             aligned(decision, written, n - 2 - ALIGN_BITS, n - 4);
      free(decision);
      if (!good) {
        free(samples[read]);
        free(data[read]);
        samples[read] = NULL;
        data[read] = NULL;
        continue;
      }
    }
    setup->trained_reads++;
    train_means(sums, samples[read], data[read] + 4, n);
  }
  if (setup->trained_reads == 0) fail("no training read locked");

  memset(&setup->det_fparams, 0, sizeof(setup->det_fparams));
  for (p = 0; p < BRD_DET_PATTERNS; p++)
    for (i = 0; i < BRD_DET_TAPS; i++)
      if (sums->count[p] > 0.0) setup->det_fparams.mu[p][i] = sums->sum[p][i] / sums->count[p];
  for (read = 0; read < TRAIN_READS; read++) {
    if (!samples[read]) continue;
    train_noise(sums, &setup->det_fparams, samples[read], data[read] + 4, n);
    free(samples[read]);
    free(data[read]);
  }
  train_finish(sums, &setup->det_fparams);
  brd_det_train_opts_default(&opts);
  brd_det_quantize(&setup->det_cfg, &opts, &setup->det_fparams, &setup->det_params);
  free(sums);
  front_free(&front);
}

/* Index of the next read to run, or -1 when all are taken; its outcome is cleared */
static int next_read(job_t *job) {
  int index;

  pthread_mutex_lock(&job->lock);
  index = job->next < job->setup->options->sectors ? job->next++ : -1;
  pthread_mutex_unlock(&job->lock);
  if (index >= 0) memset(&job->outcomes[index], 0, sizeof(outcome_t));
  return index;
}

/* Error rate: codeword, channel, front end, detector and decoder */
static void *fer_worker(void *argument) {
  job_t *job = (job_t *)argument;
  const setup_t *setup = job->setup;
  const options_t *options = setup->options;
  const brd_code_t *code = &setup->code;
  int n = setup->cfg.n_bits;
  uint8_t *info = (uint8_t *)malloc((size_t)code->k + 1);
  uint8_t *bits = (uint8_t *)malloc((size_t)n);
  uint8_t *decision = (uint8_t *)malloc((size_t)n);
  int16_t *samples = (int16_t *)malloc((size_t)n * sizeof(int16_t));
  brd_cfg_t decode_cfg;
  brd_regs_t regs;
  brd_decoder_t *decoder;
  brd_sector_t sector;
  brd_result_t result;
  front_t front;

  memset(&front, 0, sizeof(front));
  memset(&sector, 0, sizeof(sector));
  memset(&result, 0, sizeof(result));
  decoder = NULL;
  if (!info || !bits || !decision || !samples) fail("out of memory");
  if (options->task == TASK_FER) {
    brd_cfg_set(&decode_cfg, 16, 6, 6);
    brd_regs_default(&regs);
    decoder = brd_decoder_new(code, &decode_cfg);
    if (!decoder || brd_sector_alloc(&sector, code->n) != 0 ||
        brd_result_alloc(&result, code->n) != 0)
      fail("out of memory");
  }

  for (;;) {
    int index = next_read(job);
    outcome_t *outcome = &job->outcomes[index < 0 ? 0 : index];
    brd_rng_t rng;
    const double *y;
    const uint8_t *written;
    double t;
    int i;

    if (index < 0) break;

    /* Codeword and its read */
    brd_rng_seed(&rng, options->seed, STREAM_READ + (uint64_t)index);
    if (options->task == TASK_FER) {
      for (i = 0; i < code->k; i++) info[i] = (uint8_t)(brd_rng_next(&rng) >> 60);
      brd_code_encode(code, info, sector.word);
      sector.has_word = 1;
      for (i = 0; i < n; i++)
        bits[i] = (uint8_t)((sector.word[i / BRD_DET_BITS_PER_SYMBOL] >> (i % BRD_DET_BITS_PER_SYMBOL)) & 1);
    }
    t = 1.0 + options->offset_max / 100.0 * (2.0 * brd_rng_uniform(&rng) - 1.0);
    write_read(setup, options->chain, &front, options->task == TASK_FER ? bits : NULL, t, &rng);
    y = front_samples(setup, options->chain, &front, &rng);
    if (!y) {
      outcome->failed = 1;
      continue;
    }
    outcome->found = 1;
    written = front.written.bits + front.written.data_start;

    /* Tentative decisions and the lock */
    fdts_decide(setup, y, n - 2, written, decision);
    outcome->wrong_bit = !aligned(decision, written, 2, ALIGN_BITS);
    outcome->slipped = !outcome->wrong_bit && !aligned(decision, written, n - 2 - ALIGN_BITS, n - 4);
    outcome->fdts_errors = shift_errors(decision, written, 0, n - 2, 0);
    outcome->viterbi_errors = viterbi_errors(setup, y, n, written);
    if (options->task == TASK_LOCK) {
      outcome->failed = outcome->wrong_bit || outcome->slipped;
      continue;
    }

    /* Detector and decoder */
    for (i = 0; i < n; i++) samples[i] = to_sample(y[i], setup->cfg.out_w);
    if (brd_det_sector_symbols(&setup->det_cfg, &setup->det_params, &setup->det_fparams,
                               BRD_DET_FIXED, samples, n, &sector) != 0)
      fail("detector refused a sector");
    for (i = 0; i < code->n; i++)
      outcome->det_bit_errors += __builtin_popcount((unsigned)(sector.hd[i] ^ sector.word[i]));
    if (!options->decode) continue;
    if (brd_decode_fixed(decoder, &sector, &regs, index, &result) != 0)
      fail("decoder refused a sector");
    outcome->iterations = result.iterations;
    outcome->failed = !result.converged;
    for (i = 0; i < code->k; i++) outcome->failed |= result.hd[i] != sector.word[i];
  }

  if (decoder) {
    brd_result_free(&result);
    brd_sector_free(&sector);
    brd_decoder_free(decoder);
  }
  front_free(&front);
  free(info);
  free(bits);
  free(decision);
  free(samples);
  return NULL;
}

/* Word length: the fixed-point output against the float model with the unrounded set */
static void *wordlength_worker(void *argument) {
  job_t *job = (job_t *)argument;
  const setup_t *setup = job->setup;
  const options_t *options = setup->options;
  double scale = ldexp(1.0, 8 - setup->cfg.out_w);
  front_t front;

  memset(&front, 0, sizeof(front));
  for (;;) {
    int index = next_read(job);
    outcome_t *outcome = &job->outcomes[index < 0 ? 0 : index];
    brd_rng_t rng;
    int i;

    if (index < 0) break;

    brd_rng_seed(&rng, options->seed, STREAM_READ + (uint64_t)index);
    write_read(setup, CHAIN_FIXED, &front, NULL,
               1.0 + options->offset_max / 100.0 * (2.0 * brd_rng_uniform(&rng) - 1.0), &rng);
    equalize(setup, &front, BRD_EQ_FIXED, 0, &front.read);
    equalize(setup, &front, BRD_EQ_FLOAT, 1, &front.reference);
    outcome->found = front.read.found && front.reference.found;
    if (!outcome->found) continue;
    if (front.read.k_end != front.reference.k_end) {
      outcome->mark_differs = 1;
      continue;
    }
    for (i = 0; i < front.read.data && i < front.reference.data; i++) {
      double error = fabs(front.read.out[i] - front.reference.out[i]) * scale;
      outcome->abs_error += error;
      outcome->square_error += error * error;
      if (error > outcome->max_error) outcome->max_error = error;
      outcome->compared++;
    }
  }
  front_free(&front);
  return NULL;
}

static void run_workers(const options_t *options, job_t *job, void *(*worker)(void *)) {
  pthread_t *threads = (pthread_t *)malloc((size_t)options->threads * sizeof(pthread_t));
  int i;

  job->outcomes = (outcome_t *)calloc((size_t)options->sectors, sizeof(outcome_t));
  if (!threads || !job->outcomes) fail("out of memory");
  pthread_mutex_init(&job->lock, NULL);
  for (i = 0; i < options->threads; i++) pthread_create(&threads[i], NULL, worker, job);
  for (i = 0; i < options->threads; i++) pthread_join(threads[i], NULL);
  pthread_mutex_destroy(&job->lock);
  free(threads);
}

static void report_fer(const setup_t *setup, const job_t *job) {
  const options_t *options = setup->options;
  long found = 0, wrong_bit = 0, slips = 0, failures = 0, iterations = 0;
  long fdts = 0, viterbi = 0, det = 0, data_bits = 0;
  int i;

  for (i = 0; i < options->sectors; i++) {
    const outcome_t *outcome = &job->outcomes[i];
    found += outcome->found;
    wrong_bit += outcome->wrong_bit;
    slips += outcome->slipped;
    failures += outcome->failed;
    iterations += outcome->iterations;
    if (outcome->found && !outcome->wrong_bit && !outcome->slipped) {
      fdts += outcome->fdts_errors;
      viterbi += outcome->viterbi_errors;
      det += outcome->det_bit_errors;
      data_bits += setup->cfg.n_bits;
    }
  }
  printf("fer task %s chain %s snr %.4f pw50 %.3f offset %.3f seed %llu decode %d sectors %d "
         "found %ld missed %ld wrong_bit %ld slips %ld failures %ld iterations %ld "
         "locked_bits %ld fdts_errors %ld viterbi_errors %ld det_bit_errors %ld trained %d "
         "loop_gain 0x%08X zps 0x%08X coef",
         task_names[options->task], chain_names[options->chain], options->snr_db, options->pw50,
         options->offset_max,
         (unsigned long long)options->seed, options->decode, options->sectors, found,
         (long)options->sectors - found, wrong_bit, slips, failures, iterations, data_bits, fdts,
         viterbi, det, setup->trained_reads, options->loop_gain, options->zps);
  for (i = 0; i < setup->cfg.n_taps; i++) printf("%c%d", i ? ',' : ' ', setup->coef[i]);
  printf("\n");
}

static void report_wordlength(const setup_t *setup, const job_t *job) {
  const options_t *options = setup->options;
  long found = 0, differs = 0, compared = 0;
  double abs_sum = 0.0, square_sum = 0.0, largest = 0.0;
  int i;

  for (i = 0; i < options->sectors; i++) {
    const outcome_t *outcome = &job->outcomes[i];
    found += outcome->found;
    differs += outcome->mark_differs;
    compared += outcome->compared;
    abs_sum += outcome->abs_error;
    square_sum += outcome->square_error;
    if (outcome->max_error > largest) largest = outcome->max_error;
  }
  printf("wordlength out_w %d coef_w %d snr %.4f seed %llu sectors %d found %ld "
         "mark_differs %ld samples %ld mean_abs %.5f rms %.5f max %.5f\n",
         setup->cfg.out_w, options->coef_w, options->snr_db, (unsigned long long)options->seed,
         options->sectors, found, differs, compared, compared ? abs_sum / (double)compared : 0.0,
         compared ? sqrt(square_sum / (double)compared) : 0.0, largest);
}

/* Loop step: one read at the given SNR with a timing step a set number of DATA beats in */
static void run_step(setup_t *setup) {
  const options_t *options = setup->options;
  front_t front;
  brd_rng_t rng;
  double reference = 0.0;
  int first_data;
  int step_beat;
  int m;

  memset(&front, 0, sizeof(front));
  brd_eq_channel_default(&front.channel, &setup->cfg, 1.0, options->snr_db);
  front.channel.pw50 = options->pw50;
  front.channel.preamble_bits = options->preamble_bits;

  /* The step lands on the ADC sample of the chosen beat, estimated from the format */
  step_beat = (options->preamble_bits - 128 + 32) / 8 + options->step_beat;
  front.channel.step_sample = 8 * step_beat;
  front.channel.step_phase = options->step_phase;
  front.channel.step_t = options->step_rate != 0.0 ? 1.0 + options->step_rate / 100.0 : 0.0;
  front.channel.gate = 128;
  brd_rng_seed(&rng, options->seed, STREAM_READ);
  if (brd_eq_channel_run(&front.channel, &rng, &front.written) != 0) fail("channel failed");
  equalize(setup, &front, BRD_EQ_FIXED, 0, &front.read);
  if (!front.read.found) fail("step read found no mark");
  first_data = front.read.mark_beat + 1;

  /* Phase of beat m: the sampling time of its first sample, less 8m bits */
  for (m = first_data; m < front.read.formed; m++) {
    double sample = ldexp(front.read.position[m], -BRD_EQ_P_FRAC);
    double phase = brd_eq_channel_time(&front.channel, front.written.phase, sample) - 8.0 * m;
    if (m >= step_beat - 64 && m < step_beat) reference += phase / 64.0;
  }
  printf("step snr %.4f loop_gain 0x%08X phase %.4f rate %.4f step_beat %d mark_beat %d "
         "formed %d\n",
         options->snr_db, setup->options->loop_gain, options->step_phase, options->step_rate,
         step_beat, front.read.mark_beat, front.read.formed);
  for (m = first_data; m < front.read.formed && m < step_beat + 2048; m++) {
    double sample = ldexp(front.read.position[m], -BRD_EQ_P_FRAC);
    double phase = brd_eq_channel_time(&front.channel, front.written.phase, sample) - 8.0 * m;
    if (m < step_beat - 64) continue;
    printf("trace %d %.6f %.8f %.0f\n", m - step_beat, phase - reference,
           ldexp(front.read.period[m], -BRD_EQ_P_FRAC), front.read.timing_error[m]);
  }
  front_free(&front);
}

static void usage(FILE *stream) {
  fprintf(stream,
          "usage: brd_eq_study [options]\n"
          "  --task NAME        fer, lock, wordlength, step or coef (fer)\n"
          "  --chain NAME       fixed, float or ideal (fixed)\n"
          "  --code PATH        decoder code table (dv/cfg/code_z304_c30.txt)\n"
          "  --snr DB           channel SNR (13.7)\n"
          "  --pw50 X           PW50 in bit periods (2.0)\n"
          "  --offset-max PCT   largest ADC rate offset, drawn uniformly (0.2)\n"
          "  --sectors N        reads (100)\n"
          "  --no-decode        stop after the detector\n"
          "  --out-w N          OUT_W (8)\n"
          "  --coef-w N         COEF_W, a model-only width (10)\n"
          "  --unity-coef       load 1.0 at MAIN_TAP alone instead of the MMSE set\n"
          "  --coef LIST        load this set, comma-separated\n"
          "  --n-taps N         N_TAPS (10)\n"
          "  --loop-gain HEX    LOOP_GAIN word\n"
          "  --zps HEX          ZPS word\n"
          "  --mode HEX         MODE word\n"
          "  --thresh N         SYNC_THRESH\n"
          "  --preamble N       preamble bits (1024)\n"
          "  --step-phase X     timing step in bit periods\n"
          "  --step-rate PCT    rate step in percent\n"
          "  --step-beat N      DATA beats before the step (400)\n"
          "  --seed N           seed (1)\n"
          "  --threads N        worker threads (1)\n");
}

static int lookup(const char *name, const char *const *names, int count) {
  int i;

  for (i = 0; i < count; i++)
    if (strcmp(name, names[i]) == 0) return i;
  return -1;
}

static int parse(int argc, char **argv, options_t *options) {
  static const struct option table[] = {
      {"task", required_argument, 0, 'K'},      {"chain", required_argument, 0, 'C'},
      {"code", required_argument, 0, 'c'},      {"snr", required_argument, 0, 'S'},
      {"pw50", required_argument, 0, 'p'},      {"offset-max", required_argument, 0, 'o'},
      {"sectors", required_argument, 0, 's'},   {"no-decode", no_argument, 0, 'n'},
      {"out-w", required_argument, 0, 'w'},     {"coef-w", required_argument, 0, 'W'},
      {"unity-coef", no_argument, 0, 'R'},      {"loop-gain", required_argument, 0, 'g'},
      {"coef", required_argument, 0, 'L'},      {"n-taps", required_argument, 0, 'N'},
      {"zps", required_argument, 0, 'z'},       {"mode", required_argument, 0, 'm'},
      {"thresh", required_argument, 0, 'T'},    {"preamble", required_argument, 0, 'P'},
      {"step-phase", required_argument, 0, 'x'}, {"step-rate", required_argument, 0, 'y'},
      {"step-beat", required_argument, 0, 'b'}, {"seed", required_argument, 0, 'r'},
      {"threads", required_argument, 0, 't'},   {"help", no_argument, 0, 'h'},
      {0, 0, 0, 0}};
  int option;
  int i;

  memset(options, 0, sizeof(*options));
  options->code_path = "dv/cfg/code_z304_c30.txt";
  options->snr_db = 13.7;
  options->pw50 = 2.0;
  options->offset_max = 0.2;
  options->sectors = 100;
  options->seed = 1;
  options->threads = 1;
  options->decode = 1;
  options->out_w = 8;
  options->n_taps = 10;
  options->coef_w = BRD_EQ_COEF_W;
  options->preamble_bits = 1024;
  options->step_beat = 400;

  while ((option = getopt_long(argc, argv, "h", table, NULL)) != -1) {
    switch (option) {
      case 'K': if ((options->task = lookup(optarg, task_names, 5)) < 0) return -1; break;
      case 'C': if ((options->chain = lookup(optarg, chain_names, 3)) < 0) return -1; break;
      case 'c': options->code_path = optarg; break;
      case 'S': options->snr_db = atof(optarg); break;
      case 'p': options->pw50 = atof(optarg); break;
      case 'o': options->offset_max = atof(optarg); break;
      case 's': options->sectors = atoi(optarg); break;
      case 'n': options->decode = 0; break;
      case 'w': options->out_w = atoi(optarg); break;
      case 'W': options->coef_w = atoi(optarg); break;
      case 'R': options->unity_coef = 1; break;
      case 'N': options->n_taps = atoi(optarg); break;
      case 'L': {
        char *next = optarg;
        options->given = 1;
        for (i = 0; i < BRD_EQ_N_TAPS_MAX && *next; i++) {
          options->coef[i] = (int)strtol(next, &next, 10);
          if (*next == ',') next++;
        }
        break;
      }
      case 'g': options->loop_gain = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'z': options->zps = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'm': options->mode = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'T': options->sync_thresh = atoi(optarg); break;
      case 'P': options->preamble_bits = atoi(optarg); break;
      case 'x': options->step_phase = atof(optarg); break;
      case 'y': options->step_rate = atof(optarg); break;
      case 'b': options->step_beat = atoi(optarg); break;
      case 'r': options->seed = strtoull(optarg, NULL, 0); break;
      case 't': options->threads = atoi(optarg); break;
      default: return -1;
    }
  }
  if (optind != argc || options->sectors < 1 || options->threads < 1 || options->coef_w < 6 ||
      options->coef_w > 16 || options->preamble_bits < 256 || options->preamble_bits % 4 != 0)
    return -1;
  return 0;
}

int main(int argc, char **argv) {
  static setup_t setup;
  options_t options;
  job_t job;
  char error[256];

  if (parse(argc, argv, &options) != 0) {
    usage(stderr);
    return 2;
  }
  setup.options = &options;
  setup_equalizer(&options, &setup);
  memset(&job, 0, sizeof(job));
  job.setup = &setup;

  if (options.task == TASK_STEP) {
    run_step(&setup);
    return 0;
  }
  if (options.task == TASK_COEF) {
    int i;
    printf("coef n_taps %d snr %.4f pw50 %.3f main_tap %d exact", setup.cfg.n_taps,
           options.snr_db, options.pw50, setup.cfg.main_tap);
    for (i = 0; i < setup.cfg.n_taps; i++) printf("%c%.3f", i ? ',' : ' ', setup.exact[i]);
    printf(" rounded");
    for (i = 0; i < setup.cfg.n_taps; i++) printf("%c%d", i ? ',' : ' ', setup.coef[i]);
    printf("\n");
    return 0;
  }
  if (options.task == TASK_LOCK) {
    run_workers(&options, &job, fer_worker);
    report_fer(&setup, &job);
    free(job.outcomes);
    return 0;
  }
  if (options.task == TASK_WORDLENGTH) {
    run_workers(&options, &job, wordlength_worker);
    report_wordlength(&setup, &job);
    free(job.outcomes);
    return 0;
  }

  if (brd_code_load(&setup.code, options.code_path, error, sizeof(error)) != 0) fail(error);
  if (brd_code_prepare_encoder(&setup.code) != 0) fail("code cannot be encoded");
  if (BRD_DET_BITS_PER_SYMBOL * setup.code.n != setup.cfg.n_bits) fail("code length is not N_BITS");
  if (brd_det_cfg_set(&setup.det_cfg, setup.cfg.out_w, 192, 32, 8, setup.cfg.n_bits, 12, 255,
                      12) != 0)
    fail("detector configuration refused");
  train_detector(&setup, options.chain);
  run_workers(&options, &job, fer_worker);
  report_fer(&setup, &job);
  free(job.outcomes);
  brd_code_free(&setup.code);
  return 0;
}
