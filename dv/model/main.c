/* Command-line driver of the reference model for error-rate runs */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "brd_model.h"

typedef struct {
  int iterations;
  int converged;
  int unsatisfied;
  int changed;
  int retry;
  int errors;
  int failed;
  double milliseconds;
} outcome_t;

typedef struct {
  const brd_code_t *code;
  brd_cfg_t cfg;
  brd_regs_t regs;
  brd_channel_t channel;
  int floating;
  int sectors;
  uint64_t seed;
  int next;
  pthread_mutex_t lock;
  outcome_t *outcomes;
} job_t;

static double clock_ms(clockid_t clock) {
  struct timespec time;
  clock_gettime(clock, &time);
  return (double)time.tv_sec * 1e3 + (double)time.tv_nsec * 1e-6;
}

/* Sector s always gets stream s of the seed, whatever thread takes it */
static void *worker(void *argument) {
  job_t *job = (job_t *)argument;
  brd_decoder_t *decoder = brd_decoder_new(job->code, &job->cfg);
  brd_sector_t sector;
  brd_result_t result;
  int k = job->code->k;

  brd_sector_alloc(&sector, job->code->n);
  brd_result_alloc(&result, job->code->n);
  for (;;) {
    brd_rng_t rng;
    outcome_t *outcome;
    double start;
    int index;
    int n;

    pthread_mutex_lock(&job->lock);
    index = job->next++;
    pthread_mutex_unlock(&job->lock);
    if (index >= job->sectors) break;

    outcome = &job->outcomes[index];
    brd_rng_seed(&rng, job->seed, (uint64_t)index + 1);
    brd_sector_build(&sector, job->code, &job->cfg, &job->channel, &rng);
    start = clock_ms(CLOCK_THREAD_CPUTIME_ID);
    if (job->floating)
      brd_decode_float(decoder, &sector, &job->regs, index, &result);
    else
      brd_decode_fixed(decoder, &sector, &job->regs, index, &result);
    outcome->milliseconds = clock_ms(CLOCK_THREAD_CPUTIME_ID) - start;

    outcome->iterations = result.iterations;
    outcome->converged = result.converged;
    outcome->unsatisfied = result.unsatisfied;
    outcome->changed = result.changed;
    outcome->retry = result.retry;
    outcome->errors = 0;
    if (sector.has_word) {
      for (n = 0; n < k; n++) outcome->errors += result.hd[n] != sector.word[n];
      outcome->failed = outcome->errors != 0 || !result.converged;
    } else {
      outcome->failed = !result.converged;
    }
  }
  brd_result_free(&result);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  return NULL;
}

static void usage(void) {
  printf(
      "usage: brd_model [options]\n"
      "  --code PATH         code table (dv/cfg/code_z304_c30.txt)\n"
      "  --sectors N         sectors to run (100)\n"
      "  --ebn0 DB           Eb/N0 in dB (4.0)\n"
      "  --mode fixed|float  decoder mode (fixed)\n"
      "  --kind NAME         awgn, tie, burst, zero or random (awgn)\n"
      "  --burst-start N     first erased symbol of a burst (0)\n"
      "  --burst-length N    erased symbols of a burst (64)\n"
      "  --p N               lanes, accepted for completeness (16)\n"
      "  --nm N              V2C list length n_m (6)\n"
      "  --wm N              message width W_m (6)\n"
      "  --offset N          fill offset (0)\n"
      "  --limit N           iteration limit (20)\n"
      "  --retry             enable the retry attempt\n"
      "  --retry-offset N    fill offset of the retry (1)\n"
      "  --retry-limit N     iteration limit of the retry (20)\n"
      "  --qscale X          channel quantization scale (2)\n"
      "  --seed N            random seed (1)\n"
      "  --threads N         worker threads (1)\n"
      "  --quiet             print the summary only\n");
}

static int kind_from_name(const char *name) {
  static const char *names[] = {"awgn", "zero", "burst", "tie", "custom", "random"};
  int kind;
  for (kind = 0; kind < 6; kind++)
    if (strcmp(name, names[kind]) == 0 && kind != BRD_KIND_CUSTOM) return kind;
  return -1;
}

int main(int argc, char **argv) {
  static const struct option options[] = {{"code", required_argument, 0, 'c'},
                                          {"sectors", required_argument, 0, 's'},
                                          {"ebn0", required_argument, 0, 'e'},
                                          {"mode", required_argument, 0, 'm'},
                                          {"kind", required_argument, 0, 'k'},
                                          {"burst-start", required_argument, 0, 'B'},
                                          {"burst-length", required_argument, 0, 'L'},
                                          {"p", required_argument, 0, 'p'},
                                          {"nm", required_argument, 0, 'n'},
                                          {"wm", required_argument, 0, 'w'},
                                          {"offset", required_argument, 0, 'o'},
                                          {"limit", required_argument, 0, 'l'},
                                          {"retry", no_argument, 0, 'r'},
                                          {"retry-offset", required_argument, 0, 'O'},
                                          {"retry-limit", required_argument, 0, 'R'},
                                          {"qscale", required_argument, 0, 'q'},
                                          {"seed", required_argument, 0, 'S'},
                                          {"threads", required_argument, 0, 't'},
                                          {"quiet", no_argument, 0, 'Q'},
                                          {"help", no_argument, 0, 'h'},
                                          {0, 0, 0, 0}};
  const char *code_path = "dv/cfg/code_z304_c30.txt";
  brd_code_t code;
  job_t job;
  pthread_t *threads;
  char error[256];
  int p = 16;
  int n_m = 6;
  int w_m = 6;
  int thread_count = 1;
  int quiet = 0;
  int option;
  int i;
  long failures = 0;
  long unconverged = 0;
  long iterations = 0;
  double milliseconds = 0.0;
  double wall;

  memset(&job, 0, sizeof(job));
  brd_regs_default(&job.regs);
  job.sectors = 100;
  job.seed = 1;
  job.channel.kind = BRD_KIND_AWGN;
  job.channel.ebn0_db = 4.0;
  job.channel.qscale = 2.0;
  job.channel.burst_length = 64;

  while ((option = getopt_long(argc, argv, "h", options, NULL)) != -1) {
    switch (option) {
      case 'c':
        code_path = optarg;
        break;
      case 's':
        job.sectors = atoi(optarg);
        break;
      case 'e':
        job.channel.ebn0_db = atof(optarg);
        break;
      case 'm':
        if (strcmp(optarg, "float") != 0 && strcmp(optarg, "fixed") != 0) {
          fprintf(stderr, "brd_model: mode must be fixed or float\n");
          return 2;
        }
        job.floating = strcmp(optarg, "float") == 0;
        break;
      case 'k':
        job.channel.kind = kind_from_name(optarg);
        if (job.channel.kind < 0) {
          fprintf(stderr, "brd_model: unknown sector kind %s\n", optarg);
          return 2;
        }
        break;
      case 'B':
        job.channel.burst_start = atoi(optarg);
        break;
      case 'L':
        job.channel.burst_length = atoi(optarg);
        break;
      case 'p':
        p = atoi(optarg);
        break;
      case 'n':
        n_m = atoi(optarg);
        break;
      case 'w':
        w_m = atoi(optarg);
        break;
      case 'o':
        job.regs.offset = atoi(optarg);
        break;
      case 'l':
        job.regs.limit = atoi(optarg);
        break;
      case 'r':
        job.regs.retry_enable = 1;
        break;
      case 'O':
        job.regs.retry_offset = atoi(optarg);
        break;
      case 'R':
        job.regs.retry_limit = atoi(optarg);
        break;
      case 'q':
        job.channel.qscale = atof(optarg);
        break;
      case 'S':
        job.seed = strtoull(optarg, NULL, 0);
        break;
      case 't':
        thread_count = atoi(optarg);
        break;
      case 'Q':
        quiet = 1;
        break;
      default:
        usage();
        return option == 'h' ? 0 : 2;
    }
  }

  /* Configuration */
  if (brd_cfg_set(&job.cfg, p, n_m, w_m) != 0 || brd_regs_check(&job.regs, &job.cfg) != 0 ||
      job.sectors < 1 || thread_count < 1 || !(job.channel.qscale > 0.0)) {
    fprintf(stderr, "brd_model: illegal option value\n");
    return 2;
  }
  if (brd_code_load(&code, code_path, error, sizeof(error)) != 0) {
    fprintf(stderr, "brd_model: %s\n", error);
    return 2;
  }
  if (code.z % p != 0) {
    fprintf(stderr, "brd_model: P %d does not divide Z %d\n", p, code.z);
    return 2;
  }
  if (brd_code_prepare_encoder(&code) != 0) {
    fprintf(stderr, "brd_model: parity part of %s is singular\n", code_path);
    return 2;
  }

  /* Sectors */
  job.code = &code;
  job.outcomes = (outcome_t *)calloc((size_t)job.sectors, sizeof(outcome_t));
  pthread_mutex_init(&job.lock, NULL);
  threads = (pthread_t *)malloc((size_t)thread_count * sizeof(pthread_t));
  wall = clock_ms(CLOCK_MONOTONIC);
  for (i = 0; i < thread_count; i++) pthread_create(&threads[i], NULL, worker, &job);
  for (i = 0; i < thread_count; i++) pthread_join(threads[i], NULL);
  wall = clock_ms(CLOCK_MONOTONIC) - wall;

  /* Report */
  for (i = 0; i < job.sectors; i++) {
    const outcome_t *outcome = &job.outcomes[i];
    if (!quiet)
      printf("sector %d iterations %d converged %d unsatisfied %d changed %d retry %d errors %d\n",
             i, outcome->iterations, outcome->converged, outcome->unsatisfied, outcome->changed,
             outcome->retry, outcome->errors);
    failures += outcome->failed;
    unconverged += !outcome->converged;
    iterations += outcome->iterations;
    milliseconds += outcome->milliseconds;
  }
  printf("summary mode %s ebn0 %.3f z %d n_m %d w_m %d offset %d limit %d qscale %g seed %llu\n",
         job.floating ? "float" : "fixed", job.channel.ebn0_db, code.z, n_m, w_m, job.regs.offset,
         job.regs.limit, job.channel.qscale, (unsigned long long)job.seed);
  printf(
      "sectors %d failures %ld sector_failure_rate %.4e unconverged %ld average_iterations %.3f\n",
      job.sectors, failures, (double)failures / job.sectors, unconverged,
      (double)iterations / job.sectors);
  printf("decode_cpu_ms_per_sector %.3f decode_cpu_ms_per_iteration %.3f wall_ms %.1f threads %d\n",
         milliseconds / job.sectors, iterations ? milliseconds / (double)iterations : 0.0, wall,
         thread_count);

  pthread_mutex_destroy(&job.lock);
  free(threads);
  free(job.outcomes);
  brd_code_free(&code);
  return 0;
}
