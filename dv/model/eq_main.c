/* Command-line driver of the equalizer model: lock and tentative error rates over channel reads */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_eq_model.h"

#define STREAM_READ 0xE0C4
#define OFFSETS_MAX 16

typedef struct {
  brd_eq_cfg_t cfg;
  brd_eq_params_t params;
  int coef[BRD_EQ_N_TAPS_MAX];
  int load;
  int arith;
  int reads;
  int seed;
  double snr_db;
  double pw50;
  double jitter_share;
  int preamble_bits;
  int data_bits;
  double t;
  int next;
  long long found;
  long long missed;
  long long false_marks;
  long long slips;
  long long bits;
  long long bit_errors;
  long long worst_read;
  double worst_t_error;
  int last_missed_seed;
  pthread_mutex_t lock;
} job_t;

static void usage(void) {
  printf(
      "usage: brd_eq_model [options]\n"
      "  --reads N           reads a point (200)\n"
      "  --snr DB            channel SNR in dB (9.65)\n"
      "  --offset PCT        ADC rate offset from FREQ_INIT in percent, repeatable (-0.2 0 0.2)\n"
      "  --freq X            FREQ_INIT as a period ratio (1.0)\n"
      "  --pw50 X            PW50 in bit periods (2.0)\n"
      "  --jitter X          jitter share of the noise power (0.5)\n"
      "  --coef unity|mmse   start coefficients (mmse)\n"
      "  --float             run the floating-point mode\n"
      "  --loop-gain HEX     LOOP_GAIN word\n"
      "  --zps HEX           ZPS word\n"
      "  --mode HEX          MODE word\n"
      "  --thresh N          SYNC_THRESH\n"
      "  --lms-mu N          turn LMS on with this LMS_MU\n"
      "  --preamble N        preamble bits (1024)\n"
      "  --bits N            data bits a read (N_BITS)\n"
      "  --threads N         worker threads (3)\n"
      "  --seed N            random seed (1)\n");
}

/* Decisions over bits first to last match the data better than at a shift of one or two */
static int aligned(const brd_eq_read_t *read, const brd_eq_channel_read_t *written, int first,
                   int last) {
  int errors[5] = {0, 0, 0, 0, 0};
  int shift;
  int i;

  if (first < 2) first = 2;
  for (shift = -2; shift <= 2; shift++)
    for (i = first; i < last; i++)
      errors[shift + 2] +=
          read->decision[read->k_end + 1 + i] != written->bits[written->data_start + i + shift];
  for (shift = 0; shift < 5; shift++)
    if (shift != 2 && errors[shift] <= errors[2]) return 0;
  return 1;
}

/* A read counts as locked when its tentative decisions match the data */
static void *worker(void *argument) {
  job_t *job = (job_t *)argument;
  brd_eq_channel_t channel;
  brd_eq_channel_read_t written;
  brd_eq_read_t read;
  brd_eq_live_t live;
  brd_rng_t rng;

  memset(&written, 0, sizeof(written));
  brd_eq_read_init(&read);
  brd_eq_channel_default(&channel, &job->cfg, job->t, job->snr_db);
  channel.pw50 = job->pw50;
  channel.jitter_share = job->jitter_share;
  channel.preamble_bits = job->preamble_bits;
  channel.data_bits = job->data_bits;

  for (;;) {
    int index;
    int errors = 0;
    int misaligned = 0;
    int slipped = 0;
    int i;

    pthread_mutex_lock(&job->lock);
    index = job->next++;
    pthread_mutex_unlock(&job->lock);
    if (index >= job->reads) break;

    brd_rng_seed(&rng, (uint64_t)job->seed, STREAM_READ + (uint64_t)index * 0x10000);
    if (brd_eq_channel_run(&channel, &rng, &written) != 0) break;
    brd_eq_live_reset(&job->cfg, &live);
    brd_eq_run(&job->cfg, &job->params, &live, job->arith, written.adc, written.adc_beats, 0,
               job->load, job->coef, &read);

    if (read.found) {
      for (i = 2; i < read.data - 4; i++)
        errors += read.decision[read.k_end + 1 + i] != written.bits[written.data_start + i];
      misaligned = !aligned(&read, &written, 2, 1024);
      slipped = !misaligned && !aligned(&read, &written, read.data - 1028, read.data - 4);
    }
    pthread_mutex_lock(&job->lock);
    if (!read.found) {
      job->missed++;
      job->last_missed_seed = index;
    } else if (misaligned) {
      job->false_marks++;
      job->last_missed_seed = index;
    } else if (slipped) {
      job->slips++;
      job->last_missed_seed = index;
    } else {
      double t_error = fabs(read.final_t / 1048576.0 - job->t);
      job->found++;
      job->bits += read.data;
      job->bit_errors += errors;
      if (errors > job->worst_read) job->worst_read = errors;
      if (t_error > job->worst_t_error) job->worst_t_error = t_error;
    }
    pthread_mutex_unlock(&job->lock);
  }
  brd_eq_channel_free(&written);
  brd_eq_read_free(&read);
  return NULL;
}

int main(int argc, char **argv) {
  static const struct option long_options[] = {
      {"reads", required_argument, 0, 'r'},  {"snr", required_argument, 0, 's'},
      {"offset", required_argument, 0, 'o'}, {"freq", required_argument, 0, 'f'},
      {"pw50", required_argument, 0, 'p'},   {"jitter", required_argument, 0, 'j'},
      {"coef", required_argument, 0, 'c'},   {"float", no_argument, 0, 'F'},
      {"loop-gain", required_argument, 0, 'g'}, {"zps", required_argument, 0, 'z'},
      {"mode", required_argument, 0, 'm'},   {"thresh", required_argument, 0, 'T'},
      {"lms-mu", required_argument, 0, 'l'}, {"preamble", required_argument, 0, 'P'},
      {"bits", required_argument, 0, 'b'},   {"threads", required_argument, 0, 't'},
      {"seed", required_argument, 0, 'S'},   {"help", no_argument, 0, 'h'},
      {0, 0, 0, 0}};
  brd_eq_regs_t regs;
  job_t job;
  double offsets[OFFSETS_MAX] = {-0.2, 0.0, 0.2};
  int n_offsets = 0;
  double freq = 1.0;
  int threads = 3;
  int unity = 0;
  int option;
  int point;
  int i;

  memset(&job, 0, sizeof(job));
  brd_eq_cfg_default(&job.cfg);
  brd_eq_regs_reset(&job.cfg, &regs);
  job.reads = 200;
  job.seed = 1;
  job.snr_db = 9.65;
  job.pw50 = 2.0;
  job.jitter_share = 0.5;
  job.preamble_bits = 1024;
  job.data_bits = job.cfg.n_bits;

  while ((option = getopt_long(argc, argv, "", long_options, NULL)) != -1) {
    switch (option) {
      case 'r': job.reads = atoi(optarg); break;
      case 's': job.snr_db = atof(optarg); break;
      case 'o':
        if (n_offsets < OFFSETS_MAX) offsets[n_offsets++] = atof(optarg);
        break;
      case 'f': freq = atof(optarg); break;
      case 'p': job.pw50 = atof(optarg); break;
      case 'j': job.jitter_share = atof(optarg); break;
      case 'c': unity = strcmp(optarg, "unity") == 0; break;
      case 'F': job.arith = BRD_EQ_FLOAT; break;
      case 'g': regs.loop_gain = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'z': regs.zps = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'm': regs.mode = (uint32_t)strtoul(optarg, NULL, 16); break;
      case 'T': regs.sync_ctrl = (regs.sync_ctrl & 0xFFFFu) | (uint32_t)atoi(optarg) << 16; break;
      case 'l': regs.lms = 1u | (uint32_t)atoi(optarg) << 8; break;
      case 'P': job.preamble_bits = atoi(optarg); break;
      case 'b': job.data_bits = atoi(optarg); break;
      case 't': threads = atoi(optarg); break;
      case 'S': job.seed = atoi(optarg); break;
      default: usage(); return option == 'h' ? 0 : 1;
    }
  }
  if (n_offsets == 0) n_offsets = 3;
  if (threads < 1) threads = 1;

  regs.freq_init = (uint32_t)floor(freq * 1048576.0 + 0.5);
  brd_eq_regs_params(&regs, &job.params);
  job.load = !unity;
  if (job.load && brd_eq_mmse_coef(&job.cfg, job.pw50, job.snr_db, job.jitter_share, job.coef) != 0) {
    fprintf(stderr, "brd_eq_model: MMSE training failed\n");
    return 1;
  }

  printf("SNR %.2f dB, PW50 %.2f, FREQ_INIT %d, %s coefficients, %s mode, %d reads a point\n",
         job.snr_db, job.pw50, job.params.freq_init, unity ? "unity" : "MMSE",
         job.arith == BRD_EQ_FLOAT ? "float" : "fixed", job.reads);
  printf("%10s %10s %8s %8s %8s %8s %14s %10s %10s\n", "offset %", "T", "locked", "missed", "false",
         "slipped", "tentative BER", "worst read", "worst dT");
  for (point = 0; point < n_offsets; point++) {
    pthread_t workers[64];

    job.t = freq * (1.0 + offsets[point] / 100.0);
    job.next = 0;
    job.found = job.missed = job.false_marks = job.slips = job.bits = job.bit_errors = job.worst_read = 0;
    job.worst_t_error = 0.0;
    job.last_missed_seed = -1;
    pthread_mutex_init(&job.lock, NULL);
    for (i = 0; i < threads && i < 64; i++) pthread_create(&workers[i], NULL, worker, &job);
    for (i = 0; i < threads && i < 64; i++) pthread_join(workers[i], NULL);
    pthread_mutex_destroy(&job.lock);
    printf("%10.3f %10.6f %8lld %8lld %8lld %8lld %14.3e %10lld %10.2e", offsets[point], job.t,
           job.found, job.missed, job.false_marks, job.slips,
           job.bits ? (double)job.bit_errors / (double)job.bits : 0.0, job.worst_read,
           job.worst_t_error);
    if (job.last_missed_seed >= 0) printf("  (read %d failed)", job.last_missed_seed);
    printf("\n");
    fflush(stdout);
  }
  return 0;
}
