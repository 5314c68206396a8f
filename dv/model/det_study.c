/* Error-rate driver of the detector chained into the decoder model */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"

#define STREAM_TRAIN 0xDE7A

enum { CHAIN_FIXED = 0, CHAIN_FLOAT = 1, CHAIN_ALIKE = 2 };

static const char *chain_names[] = {"fixed", "float", "alike"};

typedef struct {
  const char *code_path;
  int chain;
  double snr_db;
  int sectors;
  uint64_t seed;
  int threads;
  int decode;
  int offset;
  int limit;
  int sample_w;
  int a;
  int bm_shift;
  int bm_max;
  int pm_w;
} options_t;

typedef struct {
  int decoded;
  int iterations;
  int converged;
  int symbol_errors;
  int failed;
  int detector_bit_errors;
  int detector_symbol_errors;
} outcome_t;

typedef struct {
  const options_t *options;
  const brd_code_t *code;
  const brd_det_cfg_t *det_cfg;
  const brd_det_params_t *params;
  const brd_det_float_params_t *fparams;
  int next;
  pthread_mutex_t lock;
  outcome_t *outcomes;
} job_t;

static void fail(const char *text, int index) {
  fprintf(stderr, "brd_det_study: %s, sector %d\n", text, index);
  exit(2);
}

/* Sector s takes stream s + 1 of the seed, so every chain sees the same sectors */
static void *worker(void *argument) {
  job_t *job = (job_t *)argument;
  const options_t *options = job->options;
  const brd_code_t *code = job->code;
  int n_bits = BRD_DET_BITS_PER_SYMBOL * code->n;
  brd_det_channel_t channel;
  brd_cfg_t decode_cfg;
  brd_regs_t regs;
  brd_decoder_t *decoder;
  brd_sector_t sector;
  brd_result_t result;
  uint8_t *info = (uint8_t *)malloc((size_t)code->k);
  uint8_t *bits = (uint8_t *)malloc((size_t)n_bits);
  int16_t *samples = (int16_t *)malloc((size_t)n_bits * sizeof(int16_t));

  brd_det_channel_default(&channel, options->sample_w, options->snr_db);
  brd_cfg_set(&decode_cfg, 16, 6, 6);
  brd_regs_default(&regs);
  regs.offset = options->offset;
  regs.limit = options->limit;
  decoder = brd_decoder_new(code, &decode_cfg);
  if (!info || !bits || !samples || !decoder || brd_sector_alloc(&sector, code->n) != 0 ||
      brd_result_alloc(&result, code->n) != 0)
    fail("out of memory", -1);

  for (;;) {
    brd_rng_t rng;
    outcome_t *outcome;
    int index;
    int detector = options->chain == CHAIN_FLOAT ? BRD_DET_FLOAT : BRD_DET_FIXED;
    int n;
    int i;

    pthread_mutex_lock(&job->lock);
    index = job->next++;
    pthread_mutex_unlock(&job->lock);
    if (index >= options->sectors) break;
    outcome = &job->outcomes[index];
    memset(outcome, 0, sizeof(*outcome));

    /* Codeword, written bits and samples */
    brd_rng_seed(&rng, options->seed, (uint64_t)index + 1);
    for (n = 0; n < code->k; n++) info[n] = (uint8_t)(brd_rng_next(&rng) >> 60);
    brd_code_encode(code, info, sector.word);
    sector.has_word = 1;
    for (n = 0; n < code->n; n++)
      for (i = 0; i < BRD_DET_BITS_PER_SYMBOL; i++)
        bits[BRD_DET_BITS_PER_SYMBOL * n + i] = (uint8_t)((sector.word[n] >> i) & 1);
    brd_det_channel_run(&channel, bits, n_bits, &rng, samples);

    /* Detector */
    if (brd_det_sector_symbols(job->det_cfg, job->params, job->fparams, detector, samples, n_bits,
                               &sector) != 0)
      fail("detector refused the sector", index);
    for (n = 0; n < code->n; n++) {
      int wrong = sector.hd[n] ^ sector.word[n];
      outcome->detector_symbol_errors += wrong != 0;
      outcome->detector_bit_errors += __builtin_popcount((unsigned)wrong);
    }
    if (!options->decode) continue;

    /* Decoder */
    if (brd_decode_fixed(decoder, &sector, &regs, index, &result) != 0)
      fail("decoder refused the sector", index);
    outcome->decoded = result.decoded;
    outcome->iterations = result.iterations;
    outcome->converged = result.converged;
    for (n = 0; n < code->k; n++) outcome->symbol_errors += result.hd[n] != sector.word[n];
    outcome->failed = outcome->symbol_errors != 0 || !result.converged;
  }

  brd_result_free(&result);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  free(info);
  free(bits);
  free(samples);
  return NULL;
}

static void usage(FILE *stream) {
  fprintf(stream,
          "usage: brd_det_study [options]\n"
          "  --code PATH          decoder code table (dv/cfg/code_z304_c30.txt)\n"
          "  --chain NAME         fixed, float or alike (fixed)\n"
          "  --snr DB             channel SNR, also that of the training data (12)\n"
          "  --sectors N          sectors (1000)\n"
          "  --no-decode          detector error rates only\n"
          "  --offset N           decoder fill offset (0)\n"
          "  --limit N            decoder iteration limit (20)\n"
          "  --sample-w N         SAMPLE_W (8)\n"
          "  --a N                acquisition length A (32)\n"
          "  --bm-shift N         BM_SHIFT (12)\n"
          "  --bm-max N           BM_MAX (255)\n"
          "  --pm-w N             PM_W (12)\n"
          "  --seed N             seed of training and sectors (1)\n"
          "  --threads N          worker threads (1)\n");
}

static int parse(int argc, char **argv, options_t *options) {
  static const struct option table[] = {{"code", required_argument, 0, 'c'},
                                        {"chain", required_argument, 0, 'C'},
                                        {"snr", required_argument, 0, 'S'},
                                        {"sectors", required_argument, 0, 's'},
                                        {"no-decode", no_argument, 0, 'n'},
                                        {"offset", required_argument, 0, 'o'},
                                        {"limit", required_argument, 0, 'l'},
                                        {"sample-w", required_argument, 0, 'w'},
                                        {"a", required_argument, 0, 'a'},
                                        {"bm-shift", required_argument, 0, 'b'},
                                        {"bm-max", required_argument, 0, 'm'},
                                        {"pm-w", required_argument, 0, 'p'},
                                        {"seed", required_argument, 0, 'r'},
                                        {"threads", required_argument, 0, 't'},
                                        {"help", no_argument, 0, 'h'},
                                        {0, 0, 0, 0}};
  int option;
  int chain;

  memset(options, 0, sizeof(*options));
  options->code_path = "dv/cfg/code_z304_c30.txt";
  options->snr_db = 12.0;
  options->sectors = 1000;
  options->seed = 1;
  options->threads = 1;
  options->decode = 1;
  options->limit = 20;
  options->sample_w = 8;
  options->a = 32;
  options->bm_shift = 12;
  options->bm_max = 255;
  options->pm_w = 12;

  while ((option = getopt_long(argc, argv, "h", table, NULL)) != -1) {
    switch (option) {
      case 'c': options->code_path = optarg; break;
      case 'C':
        options->chain = -1;
        for (chain = 0; chain < 3; chain++)
          if (strcmp(optarg, chain_names[chain]) == 0) options->chain = chain;
        if (options->chain < 0) return -1;
        break;
      case 'S': options->snr_db = atof(optarg); break;
      case 's': options->sectors = atoi(optarg); break;
      case 'n': options->decode = 0; break;
      case 'o': options->offset = atoi(optarg); break;
      case 'l': options->limit = atoi(optarg); break;
      case 'w': options->sample_w = atoi(optarg); break;
      case 'a': options->a = atoi(optarg); break;
      case 'b': options->bm_shift = atoi(optarg); break;
      case 'm': options->bm_max = atoi(optarg); break;
      case 'p': options->pm_w = atoi(optarg); break;
      case 'r': options->seed = strtoull(optarg, NULL, 0); break;
      case 't': options->threads = atoi(optarg); break;
      default: return -1;
    }
  }
  if (optind != argc || options->sectors < 1 || options->threads < 1 || options->offset < 0 ||
      options->offset > 63 || options->limit < 1 || options->limit > BRD_ITER_MAX)
    return -1;
  return 0;
}

int main(int argc, char **argv) {
  options_t options;
  brd_code_t code;
  brd_det_cfg_t det_cfg;
  brd_det_channel_t train_channel;
  brd_det_train_opts_t opts;
  brd_det_params_t params;
  brd_det_float_params_t fparams;
  brd_rng_t rng;
  job_t job;
  pthread_t *threads;
  char error[256];
  long failures = 0;
  long unconverged = 0;
  long undetected = 0;
  long iterations = 0;
  long decoded = 0;
  long symbol_errors = 0;
  long detector_bit_errors = 0;
  long detector_symbol_errors = 0;
  long detector_sectors = 0;
  int i;

  if (parse(argc, argv, &options) != 0) {
    usage(stderr);
    return 2;
  }
  if (brd_code_load(&code, options.code_path, error, sizeof(error)) != 0) {
    fprintf(stderr, "brd_det_study: %s\n", error);
    return 2;
  }
  if (brd_code_prepare_encoder(&code) != 0) {
    fprintf(stderr, "brd_det_study: %s cannot be encoded\n", options.code_path);
    return 2;
  }
  if (brd_det_cfg_set(&det_cfg, options.sample_w, 192, options.a, 8,
                      BRD_DET_BITS_PER_SYMBOL * code.n, options.bm_shift, options.bm_max,
                      options.pm_w) != 0) {
    fprintf(stderr, "brd_det_study: detector configuration refused\n");
    return 2;
  }

  /* Training on its own stream, once for the run */
  brd_det_train_opts_default(&opts);
  opts.alike = options.chain == CHAIN_ALIKE;
  brd_det_channel_default(&train_channel, options.sample_w, options.snr_db);
  brd_rng_seed(&rng, options.seed, STREAM_TRAIN);
  if (brd_det_train(&det_cfg, &train_channel, &opts, &rng, &fparams, &params) != 0) {
    fprintf(stderr, "brd_det_study: training failed\n");
    return 2;
  }

  /* Sectors */
  memset(&job, 0, sizeof(job));
  job.options = &options;
  job.code = &code;
  job.det_cfg = &det_cfg;
  job.params = &params;
  job.fparams = &fparams;
  job.outcomes = (outcome_t *)calloc((size_t)options.sectors, sizeof(outcome_t));
  threads = (pthread_t *)malloc((size_t)options.threads * sizeof(pthread_t));
  if (!job.outcomes || !threads) {
    fprintf(stderr, "brd_det_study: out of memory\n");
    return 2;
  }
  pthread_mutex_init(&job.lock, NULL);
  for (i = 0; i < options.threads; i++) pthread_create(&threads[i], NULL, worker, &job);
  for (i = 0; i < options.threads; i++) pthread_join(threads[i], NULL);

  for (i = 0; i < options.sectors; i++) {
    const outcome_t *outcome = &job.outcomes[i];
    failures += outcome->failed;
    unconverged += options.decode && !outcome->converged;
    undetected += outcome->converged && outcome->symbol_errors != 0;
    iterations += outcome->iterations;
    decoded += outcome->decoded;
    symbol_errors += outcome->symbol_errors;
    detector_bit_errors += outcome->detector_bit_errors;
    detector_symbol_errors += outcome->detector_symbol_errors;
    detector_sectors += outcome->detector_symbol_errors != 0;
  }

  printf("det chain %s snr %.4f sample_w %d a %d bm_shift %d bm_max %d pm_w %d offset %d limit %d "
         "seed %llu decode %d sectors %d bits %ld symbols %ld det_bit_errors %ld "
         "det_symbol_errors %ld det_sectors_in_error %ld decoded %ld failures %ld unconverged %ld "
         "undetected %ld symbol_errors %ld iterations %ld gain %d gain_shift %d scale %.4f\n",
         chain_names[options.chain], options.snr_db, options.sample_w, options.a,
         options.bm_shift, options.bm_max, options.pm_w, options.offset, options.limit,
         (unsigned long long)options.seed, options.decode, options.sectors,
         (long)options.sectors * BRD_DET_BITS_PER_SYMBOL * code.n, (long)options.sectors * code.n,
         detector_bit_errors, detector_symbol_errors, detector_sectors, decoded, failures,
         unconverged, undetected, symbol_errors, iterations, params.gain, params.gain_shift,
         fparams.scale);

  pthread_mutex_destroy(&job.lock);
  free(threads);
  free(job.outcomes);
  brd_code_free(&code);
  return 0;
}
