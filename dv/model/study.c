/* Word-length and error-rate study driver for the reference model */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_model.h"

#define WIDTHS (BRD_W_M_MAX - BRD_W_M_MIN + 1)
#define LIST_KINDS 2

enum { LIST_FULL = 0, LIST_TRUNCATED = 1 };

static const char *list_names[LIST_KINDS] = {"full", "truncated"};

typedef struct {
  const char *code_path;
  int command_fer;
  int floating;
  double ebn0_db;
  double qscale;
  int sectors;
  uint64_t seed;
  int threads;
  int n_m;
  int w_m;
  int app_width;
  int offset;
  int limit;
} options_t;

/* Error of the fixed check node against the float one, for one sector */
typedef struct {
  long messages;
  long entries;
  long saturated;
  double sum_abs;
  double sum_square;
  double max_abs;
  long in_range;
  long beyond_one;
  double in_range_sum_abs;
  double in_range_sum_square;
  double in_range_max_abs;
} error_sum_t;

typedef struct {
  int decoded;
  int iterations;
  int converged;
  int symbol_errors;
  int failed;
  int float_mismatch;
  error_sum_t error[WIDTHS][LIST_KINDS];
} outcome_t;

typedef struct {
  const options_t *options;
  const brd_code_t *code;
  int next;
  pthread_mutex_t lock;
  outcome_t *outcomes;
} job_t;

/*
 * A reference above MSG_MAX counts as saturated. It enters the totals with
 * its clipping error and stays out of the in-range figures, which hold the
 * rounding error alone.
 */
static void error_add(error_sum_t *sum, double difference, int saturated) {
  double magnitude = fabs(difference);

  sum->entries++;
  sum->sum_abs += magnitude;
  sum->sum_square += difference * difference;
  if (magnitude > sum->max_abs) sum->max_abs = magnitude;
  if (saturated) {
    sum->saturated++;
    return;
  }
  sum->in_range++;
  sum->beyond_one += magnitude > 1.0 + 1e-9;
  sum->in_range_sum_abs += magnitude;
  sum->in_range_sum_square += difference * difference;
  if (magnitude > sum->in_range_max_abs) sum->in_range_max_abs = magnitude;
}

static void error_merge(error_sum_t *into, const error_sum_t *from) {
  into->messages += from->messages;
  into->entries += from->entries;
  into->saturated += from->saturated;
  into->sum_abs += from->sum_abs;
  into->sum_square += from->sum_square;
  if (from->max_abs > into->max_abs) into->max_abs = from->max_abs;
  into->in_range += from->in_range;
  into->beyond_one += from->beyond_one;
  into->in_range_sum_abs += from->in_range_sum_abs;
  into->in_range_sum_square += from->in_range_sum_square;
  if (from->in_range_max_abs > into->in_range_max_abs)
    into->in_range_max_abs = from->in_range_max_abs;
}

static int quantize(double value, double qscale, int limit) {
  double scaled = floor(value * qscale + 0.5);
  return scaled > (double)limit ? limit : (int)scaled;
}

/* Message as the fixed check node sees it, all 15 deviations kept */
static void v2c_full(const brd_cfg_t *cfg, const int16_t *t, int h, brd_v2c_t *v2c) {
  const uint8_t *mul = brd_gf_mul_table[h];
  int16_t check[BRD_Q];
  int hd;
  int x;

  for (x = 0; x < BRD_Q; x++)
    check[mul[x]] = (int16_t)(t[x] > cfg->msg_max ? cfg->msg_max : t[x]);
  for (hd = 0; hd < BRD_Q - 1 && check[hd] != 0; hd++) {
  }
  memset(v2c, 0, sizeof(*v2c));
  v2c->hd = hd;
  v2c->count = BRD_Q;
  v2c->fill = cfg->msg_max;
  for (x = 0; x < BRD_Q; x++) v2c->q[x] = check[hd ^ x];
}

/*
 * Compare in the check domain by field element, so a message whose hard
 * decision moved under quantization is still compared value by value. The
 * element that is the float hard decision is left out, as both sides hold 0
 * there unless the decisions differ, and then the other element shows it.
 */
static void compare_c2v(const brd_cfg_t *cfg, double qscale, const brd_c2v_t *fixed,
                        const brd_c2v_float_t *floating, error_sum_t *sum) {
  int y;

  sum->messages++;
  for (y = 0; y < BRD_Q; y++) {
    double reference;
    if (y == floating->hd) continue;
    reference = floating->c[y ^ floating->hd] * qscale;
    error_add(sum, (double)fixed->c[y ^ fixed->hd] - reference,
              reference > (double)cfg->msg_max);
  }
}

/*
 * Float layered decoding, the same steps in the same order as the model's
 * own float decoder. At every row the float V2C messages are also quantized
 * and passed through the fixed check node of each width, with full and with
 * truncated lists, and the outputs are compared. Nothing fixed flows back
 * into the float decoder.
 */
typedef struct {
  double *app;           /* [n][16] */
  brd_c2v_float_t *c2v;  /* [3][z][nb_cols] */
  uint8_t *hd;           /* [n] */
  brd_c2v_t *c2v_fixed;  /* [nb_cols] */
} study_state_t;

static int study_decode(const options_t *options, const brd_code_t *code,
                        const brd_cfg_t cfg[WIDTHS], const brd_sector_t *sector,
                        study_state_t *work, outcome_t *outcome) {
  int nb_cols = code->nb_cols;
  double t[BRD_MAX_COLS][BRD_Q];
  int16_t t_fixed[BRD_MAX_COLS][BRD_Q];
  brd_row_state_float_t state;
  brd_row_state_t state_fixed;
  brd_v2c_float_t v2c;
  brd_v2c_t v2c_fixed;
  int iteration;
  int layer;
  int row;
  int j;
  int n;

  for (iteration = 1; iteration <= options->limit; iteration++) {
    for (layer = 0; layer < BRD_NB_ROWS; layer++) {
      for (row = 0; row < code->z; row++) {
        size_t edge = ((size_t)layer * (size_t)code->z + (size_t)row) * (size_t)nb_cols;
        const int32_t *var = code->var + edge;
        const uint8_t *coef = code->coef + edge;
        brd_c2v_float_t *c2v = work->c2v + edge;
        int width;
        int list;

        /* Float check node */
        brd_fl_cnu_clear(&state);
        for (j = 0; j < nb_cols; j++) {
          int v = var[j];
          double channel_app[BRD_Q];
          const double *app = work->app + (size_t)v * BRD_Q;
          if (iteration == 1 && layer == 0) {
            int x;
            for (x = 0; x < BRD_Q; x++)
              channel_app[x] = sector->llr[v * BRD_Q + (x ^ sector->hd[v])];
            app = channel_app;
          }
          brd_fl_extrinsic(app, iteration == 1 ? NULL : &c2v[j], coef[j], t[j]);
          brd_fl_v2c(t[j], coef[j], &v2c);
          brd_fl_cnu_add(&state, j, &v2c);
        }
        for (j = 0; j < nb_cols; j++) brd_fl_cnu_output(&state, j, &c2v[j]);

        /* Fixed check nodes on the same messages */
        for (width = 0; width < WIDTHS; width++) {
          const brd_cfg_t *fixed_cfg = &cfg[width];
          int x;
          for (j = 0; j < nb_cols; j++)
            for (x = 0; x < BRD_Q; x++)
              t_fixed[j][x] = (int16_t)quantize(t[j][x], options->qscale, fixed_cfg->app_max);
          for (list = 0; list < LIST_KINDS; list++) {
            error_sum_t *sum = &outcome->error[width][list];
            brd_fx_cnu_clear(fixed_cfg, &state_fixed);
            for (j = 0; j < nb_cols; j++) {
              if (list == LIST_FULL)
                v2c_full(fixed_cfg, t_fixed[j], coef[j], &v2c_fixed);
              else
                brd_fx_v2c(fixed_cfg, t_fixed[j], coef[j], options->offset, &v2c_fixed);
              brd_fx_cnu_add(&state_fixed, j, &v2c_fixed);
            }
            brd_fx_cnu_output_row(fixed_cfg, &state_fixed, nb_cols, work->c2v_fixed);
            for (j = 0; j < nb_cols; j++)
              compare_c2v(fixed_cfg, options->qscale, &work->c2v_fixed[j], &c2v[j], sum);
          }
        }

        /* Float APP update */
        for (j = 0; j < nb_cols; j++)
          brd_fl_app_update(t[j], &c2v[j], coef[j], work->app + (size_t)var[j] * BRD_Q);
      }
    }

    for (n = 0; n < code->n; n++) work->hd[n] = (uint8_t)brd_fl_hd(work->app + n * BRD_Q);
    outcome->iterations = iteration;
    if (brd_code_syndrome(code, work->hd, NULL) == 0) return 1;
  }
  return 0;
}

static int count_errors(const brd_code_t *code, const brd_sector_t *sector, const uint8_t *hd) {
  int errors = 0;
  int n;
  for (n = 0; n < code->k; n++) errors += hd[n] != sector->word[n];
  return errors;
}

/* Sector s always takes stream s + 1 of the seed, as in the model's own driver */
static void *worker(void *argument) {
  job_t *job = (job_t *)argument;
  const options_t *options = job->options;
  const brd_code_t *code = job->code;
  brd_cfg_t cfg[WIDTHS];
  brd_cfg_t decode_cfg;
  brd_regs_t regs;
  brd_channel_t channel;
  brd_decoder_t *decoder;
  brd_sector_t sector;
  brd_result_t result;
  study_state_t work;
  size_t edges = (size_t)code->m * (size_t)code->nb_cols;
  int width;

  for (width = 0; width < WIDTHS; width++)
    brd_cfg_set(&cfg[width], 16, options->n_m, BRD_W_M_MIN + width);
  brd_cfg_set(&decode_cfg, 16, options->n_m, options->w_m);
  decode_cfg.app_max = (1 << options->app_width) - 1;

  brd_regs_default(&regs);
  regs.offset = options->offset;
  regs.limit = options->limit;
  memset(&channel, 0, sizeof(channel));
  channel.kind = BRD_KIND_AWGN;
  channel.ebn0_db = options->ebn0_db;
  channel.qscale = options->qscale;

  decoder = brd_decoder_new(code, &decode_cfg);
  work.app = (double *)malloc((size_t)code->n * BRD_Q * sizeof(double));
  work.c2v = (brd_c2v_float_t *)malloc(edges * sizeof(brd_c2v_float_t));
  work.hd = (uint8_t *)malloc((size_t)code->n);
  work.c2v_fixed = (brd_c2v_t *)malloc((size_t)code->nb_cols * sizeof(brd_c2v_t));
  if (!decoder || !work.app || !work.c2v || !work.hd || !work.c2v_fixed ||
      brd_sector_alloc(&sector, code->n) != 0 || brd_result_alloc(&result, code->n) != 0) {
    fprintf(stderr, "brd_study: out of memory\n");
    exit(2);
  }

  for (;;) {
    brd_rng_t rng;
    outcome_t *outcome;
    int index;

    pthread_mutex_lock(&job->lock);
    index = job->next++;
    pthread_mutex_unlock(&job->lock);
    if (index >= options->sectors) break;

    outcome = &job->outcomes[index];
    memset(outcome, 0, sizeof(*outcome));
    brd_rng_seed(&rng, options->seed, (uint64_t)index + 1);
    brd_sector_build(&sector, code, &decode_cfg, &channel, &rng);

    if (options->command_fer) {
      int status = options->floating ? brd_decode_float(decoder, &sector, &regs, index, &result)
                                     : brd_decode_fixed(decoder, &sector, &regs, index, &result);
      if (status != 0) {
        fprintf(stderr, "brd_study: decoder refused sector %d\n", index);
        exit(2);
      }
      outcome->decoded = result.decoded;
      outcome->iterations = result.iterations;
      outcome->converged = result.converged;
      outcome->symbol_errors = count_errors(code, &sector, result.hd);
      outcome->failed = outcome->symbol_errors != 0 || !result.converged;
      continue;
    }

    /* Word-length run, checked against the model's float decoder */
    if (brd_decode_float(decoder, &sector, &regs, index, &result) != 0) {
      fprintf(stderr, "brd_study: decoder refused sector %d\n", index);
      exit(2);
    }
    outcome->decoded = result.decoded;
    if (!result.decoded) {
      outcome->converged = 1;
      continue;
    }
    outcome->converged = study_decode(options, code, cfg, &sector, &work, outcome);
    outcome->symbol_errors = count_errors(code, &sector, work.hd);
    outcome->failed = outcome->symbol_errors != 0 || !outcome->converged;
    outcome->float_mismatch = outcome->iterations != result.iterations ||
                              outcome->converged != result.converged ||
                              memcmp(work.hd, result.hd, (size_t)code->n) != 0;
  }

  free(work.app);
  free(work.c2v);
  free(work.hd);
  free(work.c2v_fixed);
  brd_result_free(&result);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  return NULL;
}

static void usage(FILE *stream) {
  fprintf(stream,
          "usage: brd_study fer|wordlength [options]\n"
          "  --code PATH         code table (dv/cfg/code_z304_c30.txt)\n"
          "  --mode fixed|float  decoder mode of fer (fixed)\n"
          "  --ebn0 DB           Eb/N0 in dB (4.4)\n"
          "  --sectors N         sectors (1000)\n"
          "  --qscale X          channel and message scale (2)\n"
          "  --nm N              list length n_m (6)\n"
          "  --wm N              message width W_m of fer (6)\n"
          "  --app-width N       APP width of fer, W_m to W_m + 2 (W_m + 2)\n"
          "  --offset N          fill offset (2)\n"
          "  --limit N           iteration limit (20)\n"
          "  --seed N            seed of the sectors (1)\n"
          "  --threads N         worker threads (1)\n");
}

static int parse(int argc, char **argv, options_t *options) {
  static const struct option table[] = {{"code", required_argument, 0, 'c'},
                                        {"mode", required_argument, 0, 'm'},
                                        {"ebn0", required_argument, 0, 'e'},
                                        {"sectors", required_argument, 0, 's'},
                                        {"qscale", required_argument, 0, 'q'},
                                        {"nm", required_argument, 0, 'n'},
                                        {"wm", required_argument, 0, 'w'},
                                        {"app-width", required_argument, 0, 'a'},
                                        {"offset", required_argument, 0, 'o'},
                                        {"limit", required_argument, 0, 'l'},
                                        {"seed", required_argument, 0, 'S'},
                                        {"threads", required_argument, 0, 't'},
                                        {"help", no_argument, 0, 'h'},
                                        {0, 0, 0, 0}};
  int option;

  memset(options, 0, sizeof(*options));
  options->code_path = "dv/cfg/code_z304_c30.txt";
  options->ebn0_db = 4.4;
  options->qscale = 2.0;
  options->sectors = 1000;
  options->seed = 1;
  options->threads = 1;
  options->n_m = 6;
  options->w_m = 6;
  options->app_width = -1;
  options->offset = 0;
  options->limit = 20;

  if (argc < 2) return -1;
  if (strcmp(argv[1], "fer") == 0)
    options->command_fer = 1;
  else if (strcmp(argv[1], "wordlength") != 0)
    return -1;

  optind = 2;
  while ((option = getopt_long(argc, argv, "h", table, NULL)) != -1) {
    switch (option) {
      case 'c':
        options->code_path = optarg;
        break;
      case 'm':
        if (strcmp(optarg, "fixed") != 0 && strcmp(optarg, "float") != 0) return -1;
        options->floating = strcmp(optarg, "float") == 0;
        break;
      case 'e':
        options->ebn0_db = atof(optarg);
        break;
      case 's':
        options->sectors = atoi(optarg);
        break;
      case 'q':
        options->qscale = atof(optarg);
        break;
      case 'n':
        options->n_m = atoi(optarg);
        break;
      case 'w':
        options->w_m = atoi(optarg);
        break;
      case 'a':
        options->app_width = atoi(optarg);
        break;
      case 'o':
        options->offset = atoi(optarg);
        break;
      case 'l':
        options->limit = atoi(optarg);
        break;
      case 'S':
        options->seed = strtoull(optarg, NULL, 0);
        break;
      case 't':
        options->threads = atoi(optarg);
        break;
      default:
        return -1;
    }
  }
  if (optind != argc) return -1;

  /* The word-length run builds W_m = 5 check nodes too, so the offset must fit 5 bits */
  if (options->app_width < 0) options->app_width = options->w_m + 2;
  if (options->n_m < BRD_N_M_MIN || options->n_m > BRD_N_M_MAX || options->w_m < BRD_W_M_MIN ||
      options->w_m > BRD_W_M_MAX || options->app_width < options->w_m ||
      options->app_width > options->w_m + 2 || options->offset < 0 ||
      options->offset > (1 << BRD_W_M_MIN) - 1 || options->limit < 1 ||
      options->limit > BRD_ITER_MAX || options->sectors < 1 || options->threads < 1 ||
      !(options->qscale > 0.0))
    return -1;
  return 0;
}

static void print_error(const char *prefix, const error_sum_t *sum, double qscale) {
  double entries = sum->entries ? (double)sum->entries : 1.0;
  double in_range = sum->in_range ? (double)sum->in_range : 1.0;

  printf(
      "%s messages %ld entries %ld saturated %ld mae %.6f rmse %.6f mme %.6f in_range_mae %.6f "
      "in_range_rmse %.6f in_range_mme %.6f beyond_one %ld lsb_llr %.6f\n",
      prefix, sum->messages, sum->entries, sum->saturated, sum->sum_abs / entries,
      sqrt(sum->sum_square / entries), sum->max_abs, sum->in_range_sum_abs / in_range,
      sqrt(sum->in_range_sum_square / in_range), sum->in_range_max_abs, sum->beyond_one,
      1.0 / qscale);
}

int main(int argc, char **argv) {
  options_t options;
  brd_code_t code;
  job_t job;
  pthread_t *threads;
  error_sum_t total[WIDTHS][LIST_KINDS];
  char error[256];
  long failures = 0;
  long unconverged = 0;
  long undetected = 0;
  long iterations = 0;
  long decoded = 0;
  long symbol_errors = 0;
  long mismatches = 0;
  int width;
  int list;
  int i;

  if (parse(argc, argv, &options) != 0) {
    usage(stderr);
    return 2;
  }
  if (brd_code_load(&code, options.code_path, error, sizeof(error)) != 0) {
    fprintf(stderr, "brd_study: %s\n", error);
    return 2;
  }
  if (code.nb_cols > BRD_MAX_COLS || brd_code_prepare_encoder(&code) != 0) {
    fprintf(stderr, "brd_study: %s cannot be encoded\n", options.code_path);
    return 2;
  }

  /* Sectors */
  memset(&job, 0, sizeof(job));
  job.options = &options;
  job.code = &code;
  job.outcomes = (outcome_t *)calloc((size_t)options.sectors, sizeof(outcome_t));
  threads = (pthread_t *)malloc((size_t)options.threads * sizeof(pthread_t));
  if (!job.outcomes || !threads) {
    fprintf(stderr, "brd_study: out of memory\n");
    return 2;
  }
  pthread_mutex_init(&job.lock, NULL);
  for (i = 0; i < options.threads; i++) pthread_create(&threads[i], NULL, worker, &job);
  for (i = 0; i < options.threads; i++) pthread_join(threads[i], NULL);

  /* Sums in sector order, so the figures do not depend on the thread count */
  memset(total, 0, sizeof(total));
  for (i = 0; i < options.sectors; i++) {
    const outcome_t *outcome = &job.outcomes[i];
    failures += outcome->failed;
    unconverged += !outcome->converged;
    undetected += outcome->converged && outcome->symbol_errors != 0;
    iterations += outcome->iterations;
    decoded += outcome->decoded;
    symbol_errors += outcome->symbol_errors;
    mismatches += outcome->float_mismatch;
    for (width = 0; width < WIDTHS; width++)
      for (list = 0; list < LIST_KINDS; list++)
        error_merge(&total[width][list], &outcome->error[width][list]);
  }

  /* Report */
  if (options.command_fer) {
    printf(
        "fer mode %s ebn0 %.4f qscale %g n_m %d w_m %d app_width %d offset %d limit %d seed %llu "
        "sectors %d decoded %ld failures %ld unconverged %ld undetected %ld symbol_errors %ld "
        "iterations %ld\n",
        options.floating ? "float" : "fixed", options.ebn0_db, options.qscale, options.n_m,
        options.w_m, options.app_width, options.offset, options.limit,
        (unsigned long long)options.seed, options.sectors, decoded, failures, unconverged,
        undetected, symbol_errors, iterations);
  } else {
    printf(
        "wordlength ebn0 %.4f qscale %g n_m %d offset %d limit %d seed %llu sectors %d decoded %ld "
        "failures %ld iterations %ld float_mismatches %ld\n",
        options.ebn0_db, options.qscale, options.n_m, options.offset, options.limit,
        (unsigned long long)options.seed, options.sectors, decoded, failures, iterations,
        mismatches);
    for (width = 0; width < WIDTHS; width++)
      for (list = 0; list < LIST_KINDS; list++) {
        char prefix[64];
        snprintf(prefix, sizeof(prefix), "c2v w_m %d lists %s", BRD_W_M_MIN + width,
                 list_names[list]);
        print_error(prefix, &total[width][list], options.qscale);
      }
  }

  pthread_mutex_destroy(&job.lock);
  free(threads);
  free(job.outcomes);
  brd_code_free(&code);
  return mismatches ? 1 : 0;
}
