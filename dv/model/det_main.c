/* Command-line driver of the detector model: bit and symbol error rates of both detectors */
#define _POSIX_C_SOURCE 200809L

#include <getopt.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"

#define STREAM_TRAIN 0xDE7A

typedef struct {
  long long bits;
  long long bit_errors;
  long long symbols;
  long long symbol_errors;
  long long sectors_with_errors;
  long long reliabilities;
  long long saturated;
  double reliability_sum;
} tally_t;

static void usage(void) {
  printf(
      "usage: brd_det_model [options]\n"
      "  --snr DB            channel SNR in dB (16)\n"
      "  --train-snr DB      SNR of the training data (the channel SNR)\n"
      "  --sectors N         sectors to run (20)\n"
      "  --bits N            bits a sector, a multiple of 8 (36480)\n"
      "  --jitter X          jitter share of the noise power (0.5)\n"
      "  --order N           predictor order, 0 to 2 (2)\n"
      "  --alike             all eight predictor sets alike\n"
      "  --scale X           metric units per nat (16)\n"
      "  --sample-w N        sample width (8)\n"
      "  --seed N            random seed (1)\n"
      "  --params            print the trained register words\n");
}

static void count(tally_t *tally, const uint8_t *bits, const uint8_t *hd, const uint8_t *rel,
                  int n) {
  int errors = 0;
  int m;
  int i;

  for (m = 0; m < n / 4; m++) {
    int value = 0;
    for (i = 0; i < 4; i++) value |= bits[4 * m + i] << i;
    for (i = 0; i < 4; i++) tally->bit_errors += ((value ^ hd[m]) >> i) & 1;
    errors += value != hd[m];
    for (i = 0; i < BRD_DET_NUM_DEV; i++) {
      int r = rel[m * BRD_DET_NUM_DEV + i];
      tally->reliabilities++;
      tally->reliability_sum += r;
      tally->saturated += r == BRD_DET_REL_MAX;
    }
  }
  tally->bits += n;
  tally->symbols += n / 4;
  tally->symbol_errors += errors;
  tally->sectors_with_errors += errors != 0;
}

static void print_tally(const char *name, const tally_t *tally) {
  printf("%-6s bits %lld bit errors %lld ber %.3e symbol errors %lld ser %.3e sectors in error %lld"
         " mean R %.2f saturated %.4f\n",
         name, tally->bits, tally->bit_errors, (double)tally->bit_errors / (double)tally->bits,
         tally->symbol_errors, (double)tally->symbol_errors / (double)tally->symbols,
         tally->sectors_with_errors, tally->reliability_sum / (double)tally->reliabilities,
         (double)tally->saturated / (double)tally->reliabilities);
}

int main(int argc, char **argv) {
  static const struct option options[] = {{"snr", required_argument, 0, 'S'},
                                          {"train-snr", required_argument, 0, 'T'},
                                          {"sectors", required_argument, 0, 's'},
                                          {"bits", required_argument, 0, 'b'},
                                          {"jitter", required_argument, 0, 'j'},
                                          {"order", required_argument, 0, 'o'},
                                          {"alike", no_argument, 0, 'a'},
                                          {"scale", required_argument, 0, 'k'},
                                          {"sample-w", required_argument, 0, 'w'},
                                          {"seed", required_argument, 0, 'r'},
                                          {"params", no_argument, 0, 'p'},
                                          {"help", no_argument, 0, 'h'},
                                          {0, 0, 0, 0}};
  brd_det_cfg_t cfg;
  brd_det_params_t params;
  brd_det_float_params_t fparams;
  brd_det_channel_t channel;
  brd_det_channel_t train_channel;
  brd_det_train_opts_t opts;
  brd_rng_t rng;
  tally_t fixed_tally;
  tally_t float_tally;
  double snr = 16.0;
  double train_snr = -1000.0;
  double jitter = 0.5;
  int sectors = 20;
  int n = 36480;
  int sample_w = 8;
  int show_params = 0;
  unsigned long long seed = 1;
  uint8_t *bits;
  int16_t *samples;
  uint8_t *hd;
  uint8_t *rel;
  double *delta;
  int sector;
  int option;
  int m;

  brd_det_train_opts_default(&opts);
  while ((option = getopt_long(argc, argv, "", options, NULL)) != -1) {
    switch (option) {
      case 'S': snr = atof(optarg); break;
      case 'T': train_snr = atof(optarg); break;
      case 's': sectors = atoi(optarg); break;
      case 'b': n = atoi(optarg); break;
      case 'j': jitter = atof(optarg); break;
      case 'o': opts.order = atoi(optarg); break;
      case 'a': opts.alike = 1; break;
      case 'k': opts.scale = atof(optarg); break;
      case 'w': sample_w = atoi(optarg); break;
      case 'r': seed = strtoull(optarg, NULL, 0); break;
      case 'p': show_params = 1; break;
      case 'h': usage(); return 0;
      default: usage(); return 2;
    }
  }
  if (train_snr < -999.0) train_snr = snr;
  if (brd_det_cfg_set(&cfg, sample_w, 192, 32, 8, n, 12, 255, 12) != 0 || sectors < 1 ||
      jitter < 0.0 || jitter > 1.0 || opts.order < 0 || opts.order > 2 || !(opts.scale > 0.0)) {
    usage();
    return 2;
  }

  /* Training */
  brd_det_channel_default(&train_channel, sample_w, train_snr);
  train_channel.jitter_share = jitter;
  brd_rng_seed(&rng, seed, STREAM_TRAIN);
  if (brd_det_train(&cfg, &train_channel, &opts, &rng, &fparams, &params) != 0) {
    fprintf(stderr, "training failed\n");
    return 1;
  }
  printf("train snr %.2f jitter %.2f order %d alike %d scale %.3f gain %d gain_shift %d\n",
         train_snr, jitter, opts.order, opts.alike, fparams.scale, params.gain, params.gain_shift);
  if (show_params) {
    int offset;
    uint32_t word;
    for (m = 0; m < BRD_DET_SETS; m++) {
      brd_det_params_read(&params, BRD_DET_REG_SET + 4 * m, &word);
      printf("set %d q %4d %4d %4d B %3d sigma %.3f word 0x%08X\n", m, params.coef[m][0],
             params.coef[m][1], params.coef[m][2], params.bias[m], fparams.sigma[m],
             (unsigned)word);
    }
    for (offset = 0; offset < BRD_DET_PATTERNS; offset++)
      printf("mean %2d %6d%s", offset, params.mean[offset], offset % 8 == 7 ? "\n" : "  ");
  }

  /* Sectors */
  brd_det_channel_default(&channel, sample_w, snr);
  channel.jitter_share = jitter;
  bits = (uint8_t *)malloc((size_t)n);
  samples = (int16_t *)malloc((size_t)n * sizeof(int16_t));
  hd = (uint8_t *)malloc((size_t)n / 4);
  rel = (uint8_t *)malloc((size_t)n / 4 * BRD_DET_NUM_DEV);
  delta = (double *)malloc((size_t)n / 4 * BRD_DET_NUM_DEV * sizeof(double));
  if (!bits || !samples || !hd || !rel || !delta) return 1;
  memset(&fixed_tally, 0, sizeof(fixed_tally));
  memset(&float_tally, 0, sizeof(float_tally));

  for (sector = 0; sector < sectors; sector++) {
    int k;
    brd_rng_seed(&rng, seed, (uint64_t)sector);
    for (k = 0; k < n; k++) bits[k] = (uint8_t)(brd_rng_next(&rng) >> 63);
    brd_det_channel_run(&channel, bits, n, &rng, samples);

    brd_det_detect_fixed(&cfg, &params, samples, n, BRD_DET_WINDOWED, BRD_DET_MODULO, hd, rel,
                         NULL);
    count(&fixed_tally, bits, hd, rel, n);

    brd_det_detect_float(&fparams, samples, n, hd, delta);
    for (m = 0; m < n / 4 * BRD_DET_NUM_DEV; m++)
      rel[m] = (uint8_t)brd_det_float_reliability(&params, fparams.scale, delta[m]);
    count(&float_tally, bits, hd, rel, n);
  }

  printf("summary snr %.2f sectors %d bits %d seed %llu\n", snr, sectors, n, seed);
  print_tally("fixed", &fixed_tally);
  print_tally("float", &float_tally);

  free(bits);
  free(samples);
  free(hd);
  free(rel);
  free(delta);
  return 0;
}
