/* Self-tests of the reference model */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_dpi.h"
#include "brd_model.h"

static int passed;
static int failed;
static const char *cfg_dir = "../cfg";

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

static int load_code(brd_code_t *code, int z, int nb_cols) {
  char path[512];
  char error[256];

  snprintf(path, sizeof(path), "%s/code_z%d_c%d.txt", cfg_dir, z, nb_cols);
  if (brd_code_load(code, path, error, sizeof(error)) != 0) {
    printf("     %s\n", error);
    return -1;
  }
  return 0;
}

/* Field */
static void test_gf(void) {
  /* Powers of alpha as tabulated in the decoding rules */
  static const int powers[15] = {0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0xB,
                                 0x5, 0xA, 0x7, 0xE, 0xF, 0xD, 0x9};
  int errors = 0;
  int a;
  int b;
  int i;
  int j;
  char detail[128] = "";

  brd_gf_init();
  for (i = 0; i < 15; i++) errors += brd_gf_exp_table[i] != powers[i];
  report(errors == 0, "gf powers of alpha", "exp table differs");

  errors = 0;
  for (i = 0; i < 15; i++) {
    for (j = 0; j < 15; j++) {
      if (brd_gf_mul_table[powers[i]][powers[j]] != powers[(i + j) % 15]) errors++;
    }
  }
  for (a = 0; a < 16; a++) {
    errors += brd_gf_mul_table[a][0] != 0 || brd_gf_mul_table[0][a] != 0;
    for (b = 0; b < 16; b++) errors += brd_gf_mul_table[a][b] != brd_gf_mul_slow(a, b);
  }
  errors += brd_gf_mul_table[0x8][0x3] != 0xB;
  errors += brd_gf_mul_table[0x9][0x2] != 0x1;
  snprintf(detail, sizeof(detail), "%d wrong products", errors);
  report(errors == 0, "gf products", detail);

  errors = brd_gf_inv_table[0] != 0;
  for (i = 0; i < 15; i++) {
    errors += brd_gf_mul_table[powers[i]][brd_gf_inv_table[powers[i]]] != 1;
    errors += brd_gf_inv_table[powers[i]] != powers[(15 - i) % 15];
  }
  snprintf(detail, sizeof(detail), "%d wrong inverses", errors);
  report(errors == 0, "gf inverses", detail);
}

/* Generator and portable functions */
static void test_rng(void) {
  brd_rng_t rng;
  brd_rng_t again;
  uint64_t first;
  uint64_t second;
  uint64_t third;
  double worst = 0.0;
  double x;
  int i;
  int same = 1;

  /* Reference sequence of xoshiro256** from the state {1, 2, 3, 4} */
  rng.s[0] = 1;
  rng.s[1] = 2;
  rng.s[2] = 3;
  rng.s[3] = 4;
  first = brd_rng_next(&rng);
  second = brd_rng_next(&rng);
  third = brd_rng_next(&rng);
  report(first == 11520u && second == 0u && third == 1509978240u, "rng xoshiro256** sequence",
         "reference outputs differ");

  brd_rng_seed(&rng, 7, 3);
  brd_rng_seed(&again, 7, 3);
  for (i = 0; i < 1000; i++) same &= brd_rng_gauss(&rng) == brd_rng_gauss(&again);
  report(same, "rng repeatable from its seed", "two generators with one seed differ");

  for (x = 1e-9; x < 1.0; x *= 1.37) {
    double error = fabs(brd_log(x) - log(x)) / fabs(log(x));
    if (error > worst) worst = error;
  }
  for (x = -20.0; x < 20.0; x += 0.37) {
    double error = fabs(brd_exp(x) - exp(x)) / exp(x);
    if (error > worst) worst = error;
  }
  report(worst < 1e-14, "portable log and exp", "relative error above 1e-14");
}

/* Encoder gives codewords */
static void test_encoder(int z, int nb_cols) {
  brd_code_t code;
  brd_rng_t rng;
  char name[96];
  char detail[128] = "";
  int ok = 1;
  int trial;

  snprintf(name, sizeof(name), "encoder zero syndrome z%d c%d", z, nb_cols);
  if (load_code(&code, z, nb_cols) != 0) {
    report(0, name, "code table missing or unreadable");
    return;
  }
  if (brd_code_prepare_encoder(&code) != 0) {
    report(0, name, "parity part is singular");
    brd_code_free(&code);
    return;
  }

  brd_rng_seed(&rng, 11, 0);
  for (trial = 0; trial < 4 && ok; trial++) {
    uint8_t *info = (uint8_t *)malloc((size_t)code.k);
    uint8_t *word = (uint8_t *)malloc((size_t)code.n);
    int n;
    int unsatisfied;
    for (n = 0; n < code.k; n++) info[n] = (uint8_t)(brd_rng_next(&rng) >> 60);
    if (trial == 0) memset(info, 0, (size_t)code.k);
    if (trial == 1) info[0] = 1;
    brd_code_encode(&code, info, word);
    unsatisfied = brd_code_syndrome(&code, word, NULL);
    if (unsatisfied != 0 || memcmp(info, word, (size_t)code.k) != 0) {
      snprintf(detail, sizeof(detail), "trial %d leaves %d unsatisfied checks", trial, unsatisfied);
      ok = 0;
    }
    /* A single symbol error must show */
    if (ok && trial == 2) {
      word[code.n - 1] ^= 5;
      if (brd_code_syndrome(&code, word, NULL) != 3) {
        snprintf(detail, sizeof(detail), "one symbol error does not give three checks");
        ok = 0;
      }
    }
    free(info);
    free(word);
  }
  report(ok, name, detail);
  brd_code_free(&code);
}

/* Bit-error rate of the hard decisions against Q(sqrt(2 R Eb/N0)) */
static void test_channel(const brd_code_t *code, const brd_cfg_t *cfg) {
  brd_sector_t sector;
  brd_channel_t channel = {BRD_KIND_AWGN, 3.0, 2.0, 0, 0};
  brd_rng_t rng;
  double rate = (double)code->k / (double)code->n;
  double expected;
  long errors = 0;
  long bits = 0;
  int round;
  int n;
  char detail[128];

  brd_sector_alloc(&sector, code->n);
  brd_rng_seed(&rng, 5, 0);
  for (round = 0; round < 4; round++) {
    brd_sector_build(&sector, code, cfg, &channel, &rng);
    for (n = 0; n < code->n; n++) {
      int diff = sector.hd[n] ^ sector.word[n];
      errors += (diff & 1) + ((diff >> 1) & 1) + ((diff >> 2) & 1) + ((diff >> 3) & 1);
      bits += 4;
    }
  }
  expected = 0.5 * erfc(sqrt(rate * pow(10.0, 0.3)));
  snprintf(detail, sizeof(detail), "bit error rate %.4f, expected %.4f", (double)errors / bits,
           expected);
  report(fabs((double)errors / bits - expected) < 0.1 * expected, "channel bit error rate at 3 dB",
         detail);

  /* Reliability of a deviation is the sum of its bits */
  errors = 0;
  for (n = 0; n < code->n; n++) {
    const double *llr = sector.llr + n * BRD_Q;
    int eta;
    for (eta = 1; eta < BRD_Q; eta++) {
      double sum = 0.0;
      int bit;
      for (bit = 0; bit < 4; bit++)
        if ((eta >> bit) & 1) sum += llr[1 << bit];
      errors += fabs(sum - llr[eta]) > 1e-9;
      errors +=
          sector.rel[n * BRD_Q + eta] != (int)fmin(63.0, floor(llr[eta] * channel.qscale + 0.5));
    }
  }
  report(errors == 0, "channel reliabilities from bit LLRs", "sum or quantization differs");
  brd_sector_free(&sector);
}

/* Slow truncation: full sort by (delta, field element) */
static void slow_v2c(const brd_cfg_t *cfg, const int16_t *t, int h, int offset, int *hd, int *q) {
  int check[16];
  int order[15];
  int count;
  int eta;
  int i;
  int j;
  int fill;

  for (i = 0; i < 16; i++) {
    int value = t[i] > cfg->msg_max ? cfg->msg_max : t[i];
    check[brd_gf_mul_slow(h, i)] = value;
  }
  *hd = 0;
  while (check[*hd] != 0) (*hd)++;
  for (eta = 1; eta < 16; eta++) order[eta - 1] = eta;
  for (i = 0; i < 15; i++) {
    for (j = i + 1; j < 15; j++) {
      int a = order[i];
      int b = order[j];
      int key_a = check[*hd ^ a] * 16 + (*hd ^ a);
      int key_b = check[*hd ^ b] * 16 + (*hd ^ b);
      if (key_b < key_a) {
        order[i] = b;
        order[j] = a;
      }
    }
  }
  count = cfg->n_m - 1;
  fill = check[*hd ^ order[count - 1]] + offset;
  if (fill > cfg->msg_max) fill = cfg->msg_max;
  q[0] = 0;
  for (i = 0; i < 15; i++) q[order[i]] = i < count ? check[*hd ^ order[i]] : fill;
}

/* R6: equal deltas at the truncation boundary go to the lower field element */
static void test_truncation_ties(const brd_cfg_t *cfg) {
  brd_v2c_t v2c;
  int16_t t[16];
  int small[4] = {4, 8, 2, 13};
  int tied[3] = {1, 6, 10};
  int eta;
  int ok;
  int errors = 0;
  int trial;
  brd_rng_t rng;
  char detail[160];

  /* With h = 1 and z = 5, deviations 1, 6 and 10 are elements 4, 3 and 15 */
  for (eta = 0; eta < 16; eta++) t[5 ^ eta] = 30;
  t[5] = 0;
  for (eta = 0; eta < 4; eta++) t[5 ^ small[eta]] = (int16_t)(eta + 1);
  for (eta = 0; eta < 3; eta++) t[5 ^ tied[eta]] = 7;
  brd_fx_v2c(cfg, t, 1, 2, &v2c);
  ok = v2c.hd == 5 && v2c.eta[0] == 0 && v2c.value[0] == 0 && v2c.eta[1] == 4 && v2c.eta[2] == 8 &&
       v2c.eta[3] == 2 && v2c.eta[4] == 13 && v2c.eta[5] == 6 && v2c.value[5] == 7 &&
       v2c.fill == 9 && v2c.q[1] == 9 && v2c.q[10] == 9 && v2c.q[6] == 7;
  snprintf(detail, sizeof(detail), "kept deviation %d value %d fill %d, expected 6, 7 and 9",
           v2c.eta[5], v2c.value[5], v2c.fill);
  report(cfg->n_m != 6 || ok, "truncation tie goes to the lower field element (R6)", detail);

  /* Random extrinsic words with many ties against the slow sort */
  brd_rng_seed(&rng, 3, 0);
  for (trial = 0; trial < 20000; trial++) {
    int h = 1 + (int)(brd_rng_next(&rng) % 15);
    int offset = (int)(brd_rng_next(&rng) % (uint64_t)(cfg->msg_max + 1));
    int spread = trial % 3 == 0 ? 4 : cfg->app_max + 1;
    int hd;
    int q[16];
    int x;
    for (x = 0; x < 16; x++) t[x] = (int16_t)(brd_rng_next(&rng) % (uint64_t)spread);
    t[brd_rng_next(&rng) % 16] = 0;
    brd_fx_v2c(cfg, t, h, offset, &v2c);
    slow_v2c(cfg, t, h, offset, &hd, q);
    if (hd != v2c.hd) errors++;
    for (x = 0; x < 16; x++) errors += q[x] != v2c.q[x];
  }
  snprintf(detail, sizeof(detail), "%d differences", errors);
  report(errors == 0, "truncation against a full sort", detail);
}

static void add_column(brd_row_state_t *state, int column, const int *q) {
  brd_v2c_t v2c;
  int eta;
  memset(&v2c, 0, sizeof(v2c));
  for (eta = 0; eta < 16; eta++) v2c.q[eta] = (int16_t)q[eta];
  brd_fx_cnu_add(state, column, &v2c);
}

/* R3: the pair rule never uses the output column's own values */
static void test_check_node(const brd_cfg_t *cfg, int nb_cols) {
  brd_row_state_t state;
  brd_c2v_t own;
  brd_c2v_t other;
  brd_c2v_t holder;
  brd_c2v_t row[BRD_MAX_COLS];
  brd_rng_t rng;
  int q[16];
  int column;
  int eta;
  int errors = 0;
  int trial;
  char detail[160];

  brd_fx_cnu_clear(cfg, &state);
  for (column = 0; column < nb_cols; column++) {
    for (eta = 0; eta < 16; eta++) q[eta] = eta == 0 ? 0 : (eta == 3 ? 50 : 30);
    q[1] = 20;
    q[2] = 20;
    if (column == 5) {
      q[1] = 2;
      q[2] = 3;
    }
    if (column == 9) {
      q[1] = 4;
      q[2] = 5;
    }
    add_column(&state, column, q);
  }
  brd_fx_cnu_output(cfg, &state, 9, &own);
  brd_fx_cnu_output(cfg, &state, 0, &other);
  brd_fx_cnu_output(cfg, &state, 5, &holder);

  /*
   * Column 9: the pair {1, 2} has both first choices in column 5 and no second
   * choice, so deviation 3 is min(F(3) = 50, other pairs 30 + 30 = 60, MSG_MAX).
   * Column 0 takes min(3 + 4, 2 + 5) = 7. Column 5 takes min2 of both from
   * column 9, again with no second choice, so it also ends at 50.
   */
  snprintf(detail, sizeof(detail),
           "c(3) of columns 9, 0 and 5 are %d, %d and %d, expected 50, 7 and 50", own.c[3],
           other.c[3], holder.c[3]);
  report(state.idx1[1] == 5 && state.idx1[2] == 5 && state.idx2[1] == 9 && state.idx2[2] == 9 &&
             own.c[3] == (cfg->msg_max < 50 ? cfg->msg_max : 50) && other.c[3] == 7 &&
             holder.c[3] == own.c[3] && own.c[1] == 2 && own.c[2] == 3 && holder.c[1] == 4,
         "check node pair rule excludes the own column (R3)", detail);

  /* Ties keep the earlier column */
  brd_fx_cnu_clear(cfg, &state);
  for (column = 0; column < nb_cols; column++) {
    for (eta = 0; eta < 16; eta++) q[eta] = eta == 0 ? 0 : 10;
    add_column(&state, column, q);
  }
  report(state.idx1[7] == 0 && state.idx2[7] == 1 && state.min1[7] == 10 && state.min2[7] == 10,
         "check node ties keep the earlier column", "tie went to a later column");

  /* Row output against the per-column generator */
  brd_rng_seed(&rng, 9, 0);
  for (trial = 0; trial < 3000; trial++) {
    int spread = trial % 2 ? 6 : cfg->msg_max + 1;
    brd_fx_cnu_clear(cfg, &state);
    for (column = 0; column < nb_cols; column++) {
      brd_v2c_t v2c;
      memset(&v2c, 0, sizeof(v2c));
      v2c.hd = (int)(brd_rng_next(&rng) % 16);
      for (eta = 1; eta < 16; eta++) v2c.q[eta] = (int16_t)(brd_rng_next(&rng) % (uint64_t)spread);
      brd_fx_cnu_add(&state, column, &v2c);
    }
    brd_fx_cnu_output_row(cfg, &state, nb_cols, row);
    for (column = 0; column < nb_cols; column++) {
      brd_fx_cnu_output(cfg, &state, column, &own);
      errors += memcmp(&own, &row[column], sizeof(own)) != 0;
    }
  }
  snprintf(detail, sizeof(detail), "%d columns differ", errors);
  report(errors == 0, "check node row output against the column generator", detail);
}

static void test_status_format(void) {
  brd_result_t result;
  uint64_t status;

  memset(&result, 0, sizeof(result));
  result.tag = 0xBEEF;
  result.iterations = 31;
  result.converged = 1;
  result.retry = 0;
  result.length_error = 1;
  result.unsatisfied = 0xABC;
  result.changed = 0x1234;
  status = brd_result_status(&result);
  report(status == 0x0001234ABCBFBEEFull, "status beat fields", "status word differs");
}

/* Whole sectors at the default size */
static void test_sectors(void) {
  brd_code_t code;
  brd_cfg_t cfg;
  brd_sector_t sector;
  brd_result_t result;
  brd_result_t floating;
  brd_decoder_t *decoder;
  brd_regs_t regs;
  brd_rng_t rng;
  brd_channel_t channel = {BRD_KIND_AWGN, 20.0, 2.0, 0, 0};
  char detail[200];
  int ok;
  int m;

  if (load_code(&code, 304, 30) != 0 || brd_code_prepare_encoder(&code) != 0) {
    report(0, "default code", "code table missing, unreadable or singular");
    return;
  }
  brd_cfg_set(&cfg, 16, 6, 6);
  decoder = brd_decoder_new(&code, &cfg);
  brd_sector_alloc(&sector, code.n);
  brd_result_alloc(&result, code.n);
  brd_result_alloc(&floating, code.n);
  brd_regs_default(&regs);

  test_channel(&code, &cfg);
  test_truncation_ties(&cfg);
  test_check_node(&cfg, code.nb_cols);

  /* Noiseless codeword */
  brd_rng_seed(&rng, 1, 0);
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  brd_decode_fixed(decoder, &sector, &regs, 0x1234, &result);
  ok = !result.decoded && result.iterations == 0 && result.converged && result.changed == 0 &&
       memcmp(result.hd, sector.word, (size_t)code.k) == 0;
  report(ok, "noiseless codeword decodes in zero iterations", "decoded or output differs");

  channel.kind = BRD_KIND_ZERO;
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  brd_decode_fixed(decoder, &sector, &regs, 7, &result);
  ok = result.iterations == 0 && result.converged && brd_result_beat(&code, &result, 0) == 0 &&
       brd_result_beat(&code, &result, 513) == ((1ull << 21) | 7u);
  report(ok, "all-zero codeword at saturated reliability", "status or data differs");

  /* Noisy sector, fixed and float */
  channel.kind = BRD_KIND_AWGN;
  channel.ebn0_db = 4.5;
  brd_rng_seed(&rng, 2, 0);
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  brd_decode_fixed(decoder, &sector, &regs, 0x55, &result);
  ok = result.decoded && result.converged && result.iterations >= 1 && result.changed > 0 &&
       memcmp(result.hd, sector.word, (size_t)code.n) == 0;
  snprintf(detail, sizeof(detail),
           "channel %d unsatisfied, %d iterations, converged %d, changed %d",
           result.channel_unsatisfied, result.iterations, result.converged, result.changed);
  report(ok, "noisy sector at 4.5 dB converges (fixed point)", detail);
  printf("     %s\n", detail);

  brd_decode_float(decoder, &sector, &regs, 0x55, &floating);
  ok = floating.converged && memcmp(floating.hd, sector.word, (size_t)code.n) == 0;
  snprintf(detail, sizeof(detail), "%d iterations, converged %d, %d unsatisfied",
           floating.iterations, floating.converged, floating.unsatisfied);
  report(ok, "float model converges on the same sector", detail);
  printf("     %s\n", detail);

  /* Output beats */
  ok = brd_result_beats(&code) == 514;
  for (m = 0; m < 513 && ok; m++) {
    uint64_t beat = brd_result_beat(&code, &result, m);
    int k;
    for (k = 0; k < 16; k++) ok &= (int)((beat >> (4 * k)) & 0xF) == sector.word[16 * m + k];
  }
  ok &= brd_result_beat(&code, &result, 513) == brd_result_status(&result);
  report(ok, "output data beats carry the information symbols", "beat differs");

  /* Retry after a one-iteration first attempt */
  regs.limit = 1;
  regs.retry_enable = 1;
  regs.retry_offset = regs.offset;
  regs.retry_limit = 20;
  brd_decode_fixed(decoder, &sector, &regs, 0x55, &floating);
  ok = floating.retry && floating.converged && floating.iterations == result.iterations &&
       memcmp(floating.hd, result.hd, (size_t)code.n) == 0;
  report(ok, "retry starts again from the channel", "retry result differs from a first attempt");

  regs.retry_enable = 0;
  brd_decode_fixed(decoder, &sector, &regs, 0x55, &floating);
  ok = !floating.retry && floating.iterations == 1 &&
       (floating.converged == (result.iterations == 1)) &&
       floating.unsatisfied == floating.trace[1];
  report(ok, "iteration limit stops the attempt", "limit not honoured");
  brd_regs_default(&regs);

  /* Early end of frame, the missing 64 parity symbols become erasures */
  channel.ebn0_db = 6.0;
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  sector.beats = code.n / 2 - 32;
  sector.length_error = 1;
  brd_decode_fixed(decoder, &sector, &regs, 3, &result);
  ok = result.decoded && result.converged && result.length_error &&
       memcmp(result.hd, sector.word, (size_t)code.n) == 0 &&
       ((brd_result_status(&result) >> 23) & 1);
  report(ok, "early tlast gives erasures that decode", "sector not recovered");

  /* Ties at the truncation boundary and an erasure burst */
  channel.kind = BRD_KIND_TIE;
  channel.ebn0_db = 5.0;
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  brd_decode_fixed(decoder, &sector, &regs, 3, &result);
  ok = result.decoded && result.converged && memcmp(result.hd, sector.word, (size_t)code.k) == 0;
  report(ok, "sector with ties at the truncation boundary", "did not converge");

  channel.kind = BRD_KIND_BURST;
  channel.ebn0_db = 20.0;
  channel.burst_start = 1000;
  channel.burst_length = 64;
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  brd_decode_fixed(decoder, &sector, &regs, 3, &result);
  ok = result.decoded && result.converged && memcmp(result.hd, sector.word, (size_t)code.k) == 0;
  snprintf(detail, sizeof(detail), "%d iterations, converged %d, changed %d", result.iterations,
           result.converged, result.changed);
  report(ok, "64-symbol erasure burst", detail);

  /* Random word never converges */
  channel.kind = BRD_KIND_RANDOM;
  brd_sector_build(&sector, &code, &cfg, &channel, &rng);
  regs.limit = 5;
  brd_decode_fixed(decoder, &sector, &regs, 3, &result);
  ok = result.decoded && !result.converged && result.iterations == 5 && result.unsatisfied > 0;
  report(ok, "random word fails at the limit", "converged or wrong count");

  brd_result_free(&result);
  brd_result_free(&floating);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  brd_code_free(&code);
}

/* Small configurations, other widths and list lengths */
static void test_small(int z, int n_m, int w_m, double ebn0) {
  brd_code_t code;
  brd_cfg_t cfg;
  brd_sector_t sector;
  brd_result_t result;
  brd_decoder_t *decoder;
  brd_regs_t regs;
  brd_rng_t rng;
  brd_channel_t channel = {BRD_KIND_AWGN, 0.0, 2.0, 0, 0};
  char name[96];
  char detail[128];
  int converged = 0;
  int decoded = 0;
  int trial;
  int last_beat_ok = 1;

  snprintf(name, sizeof(name), "z%d n_m %d w_m %d decodes at %.1f dB", z, n_m, w_m, ebn0);
  if (load_code(&code, z, 30) != 0 || brd_code_prepare_encoder(&code) != 0) {
    report(0, name, "code table missing, unreadable or singular");
    return;
  }
  brd_cfg_set(&cfg, 4, n_m, w_m);
  decoder = brd_decoder_new(&code, &cfg);
  brd_sector_alloc(&sector, code.n);
  brd_result_alloc(&result, code.n);
  brd_regs_default(&regs);
  channel.ebn0_db = ebn0;
  brd_rng_seed(&rng, (uint64_t)z, (uint64_t)n_m);
  for (trial = 0; trial < 20; trial++) {
    brd_sector_build(&sector, &code, &cfg, &channel, &rng);
    brd_decode_fixed(decoder, &sector, &regs, trial, &result);
    decoded += result.decoded;
    converged += result.converged && memcmp(result.hd, sector.word, (size_t)code.n) == 0;
    if (code.k % 16 != 0) {
      uint64_t beat = brd_result_beat(&code, &result, code.k / 16);
      last_beat_ok &= (beat >> (4 * (code.k % 16))) == 0;
    }
  }
  snprintf(detail, sizeof(detail), "%d of 20 converged, %d decoded", converged, decoded);
  report(converged >= 18 && decoded > 0 && last_beat_ok, name, detail);
  brd_result_free(&result);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  brd_code_free(&code);
}

/*
 * Plain transcription of the decoding rules, written without the library's
 * step functions. The fixed-point decoder must match it on every sector.
 */
typedef struct {
  int iterations;
  int converged;
  int unsatisfied;
  int changed;
  int retry;
  uint8_t *hd;
} plain_result_t;

static int plain_hd(const int *app) {
  int x = 0;
  while (app[x] != 0) x++;
  return x;
}

static int plain_syndrome(const brd_code_t *code, const uint8_t *word) {
  int layer;
  int row;
  int j;
  int count = 0;
  for (layer = 0; layer < 3; layer++) {
    for (row = 0; row < code->z; row++) {
      int sum = 0;
      for (j = 0; j < code->nb_cols; j++) {
        int shift = code->shift[layer * code->nb_cols + j];
        int exponent = (code->exp_a[layer * code->nb_cols + j] +
                        code->exp_b[layer * code->nb_cols + j] * row) %
                       15;
        int h = brd_gf_exp_table[exponent];
        sum ^= brd_gf_mul_slow(h, word[j * code->z + (row + shift) % code->z]);
      }
      count += sum != 0;
    }
  }
  return count;
}

static int plain_attempt(const brd_code_t *code, const brd_cfg_t *cfg, const uint8_t *channel_z,
                         const int *channel_r, int offset, int limit, int *app, int *c2v_hd,
                         int *c2v, uint8_t *hd, int *iterations, int *unsatisfied) {
  int nb_cols = code->nb_cols;
  int msg_max = cfg->msg_max;
  int app_max = cfg->app_max;
  int k;
  int layer;
  int row;
  int j;
  int x;
  int eta;
  int n;

  for (k = 1; k <= limit; k++) {
    for (layer = 0; layer < 3; layer++) {
      for (row = 0; row < code->z; row++) {
        int t[BRD_MAX_COLS][16];
        int zv[BRD_MAX_COLS];
        int q[BRD_MAX_COLS][16];
        int var[BRD_MAX_COLS];
        int coef[BRD_MAX_COLS];
        int min1[16], idx1[16], min2[16], idx2[16];
        int beta = 0;

        for (j = 0; j < nb_cols; j++) {
          int block = layer * nb_cols + j;
          int a[16];
          int v_chk[16];
          int d[16];
          int order[15];
          int minimum = 1 << 30;
          int i;
          int m;
          int fill;
          var[j] = j * code->z + (row + code->shift[block]) % code->z;
          coef[j] = brd_gf_exp_table[(code->exp_a[block] + code->exp_b[block] * row) % 15];

          /* 1. APP source */
          for (x = 0; x < 16; x++) {
            if (k == 1 && layer == 0)
              a[x] = channel_r[var[j] * 16 + (x ^ channel_z[var[j]])];
            else
              a[x] = app[var[j] * 16 + x];
          }

          /* 2 and 3. Old C2V and extrinsic value */
          for (x = 0; x < 16; x++) {
            int y = brd_gf_mul_slow(coef[j], x);
            int old = 0;
            size_t edge = ((size_t)(layer * code->z + row)) * (size_t)nb_cols + (size_t)j;
            if (k > 1) {
              int dev = y ^ c2v_hd[edge];
              old = dev == 0 ? 0 : c2v[edge * 16 + dev];
            }
            d[x] = a[x] - old;
            if (d[x] < minimum) minimum = d[x];
          }
          for (x = 0; x < 16; x++) {
            t[j][x] = d[x] - minimum;
            if (t[j][x] > app_max) t[j][x] = app_max;
          }

          /* 4. V2C message */
          for (x = 0; x < 16; x++)
            v_chk[brd_gf_mul_slow(coef[j], x)] = t[j][x] < msg_max ? t[j][x] : msg_max;
          zv[j] = 0;
          while (v_chk[zv[j]] != 0) zv[j]++;

          /* 5. Truncation by bubble sort on (delta, element) */
          for (i = 0; i < 15; i++) order[i] = i + 1;
          for (i = 0; i < 15; i++) {
            for (m = 0; m + 1 < 15 - i; m++) {
              int ea = order[m];
              int eb = order[m + 1];
              int da = v_chk[zv[j] ^ ea];
              int db = v_chk[zv[j] ^ eb];
              if (db < da || (db == da && (zv[j] ^ eb) < (zv[j] ^ ea))) {
                order[m] = eb;
                order[m + 1] = ea;
              }
            }
          }
          fill = v_chk[zv[j] ^ order[cfg->n_m - 2]] + offset;
          if (fill > msg_max) fill = msg_max;
          q[j][0] = 0;
          for (i = 0; i < 15; i++)
            q[j][order[i]] = i < cfg->n_m - 1 ? v_chk[zv[j] ^ order[i]] : fill;
        }

        /* 6. Check node accumulation */
        for (eta = 1; eta < 16; eta++) {
          min1[eta] = msg_max;
          idx1[eta] = 0;
          min2[eta] = msg_max;
          idx2[eta] = 0;
        }
        for (j = 0; j < nb_cols; j++) {
          beta ^= zv[j];
          for (eta = 1; eta < 16; eta++) {
            if (q[j][eta] < min1[eta]) {
              min2[eta] = min1[eta];
              idx2[eta] = idx1[eta];
              min1[eta] = q[j][eta];
              idx1[eta] = j;
            } else if (q[j][eta] < min2[eta]) {
              min2[eta] = q[j][eta];
              idx2[eta] = j;
            }
          }
        }

        /* 6 and 7. Messages out and APP update */
        for (j = 0; j < nb_cols; j++) {
          size_t edge = ((size_t)(layer * code->z + row)) * (size_t)nb_cols + (size_t)j;
          int first[16], from[16], second[16], has_second[16];
          int e[16];
          int minimum = 1 << 30;
          for (eta = 1; eta < 16; eta++) {
            if (idx1[eta] != j) {
              first[eta] = min1[eta];
              from[eta] = idx1[eta];
              has_second[eta] = idx2[eta] != j;
              second[eta] = min2[eta];
            } else {
              first[eta] = min2[eta];
              from[eta] = idx2[eta];
              has_second[eta] = 0;
              second[eta] = 0;
            }
          }
          for (eta = 1; eta < 16; eta++) {
            int value = first[eta];
            int e1;
            for (e1 = 1; e1 < 16; e1++) {
              int e2 = e1 ^ eta;
              int term;
              if (e2 <= e1) continue;
              if (from[e1] != from[e2]) {
                term = first[e1] + first[e2];
              } else if (has_second[e1] && has_second[e2]) {
                term = second[e1] + first[e2] < first[e1] + second[e2] ? second[e1] + first[e2]
                                                                       : first[e1] + second[e2];
              } else if (has_second[e1]) {
                term = second[e1] + first[e2];
              } else if (has_second[e2]) {
                term = first[e1] + second[e2];
              } else {
                term = msg_max;
              }
              if (term < value) value = term;
            }
            c2v[edge * 16 + eta] = value < msg_max ? value : msg_max;
          }
          c2v[edge * 16] = 0;
          c2v_hd[edge] = beta ^ zv[j];

          for (x = 0; x < 16; x++) {
            int y = brd_gf_mul_slow(coef[j], x);
            int dev = y ^ c2v_hd[edge];
            e[x] = t[j][x] + (dev == 0 ? 0 : c2v[edge * 16 + dev]);
            if (e[x] < minimum) minimum = e[x];
          }
          for (x = 0; x < 16; x++) {
            int value = e[x] - minimum;
            app[var[j] * 16 + x] = value < app_max ? value : app_max;
          }
        }
      }
    }

    /* Stop rule */
    for (n = 0; n < code->n; n++) hd[n] = (uint8_t)plain_hd(app + n * 16);
    *iterations = k;
    *unsatisfied = plain_syndrome(code, hd);
    if (*unsatisfied == 0) return 1;
  }
  return 0;
}

static void plain_decode(const brd_code_t *code, const brd_cfg_t *cfg, const brd_sector_t *sector,
                         const brd_regs_t *regs, plain_result_t *result) {
  size_t edges = (size_t)code->m * (size_t)code->nb_cols;
  uint8_t *channel_z = (uint8_t *)malloc((size_t)code->n);
  int *channel_r = (int *)malloc((size_t)code->n * 16 * sizeof(int));
  int *app = (int *)malloc((size_t)code->n * 16 * sizeof(int));
  int *c2v_hd = (int *)malloc(edges * sizeof(int));
  int *c2v = (int *)malloc(edges * 16 * sizeof(int));
  int n;
  int eta;

  for (n = 0; n < code->n; n++) {
    int erased = n >= 2 * sector->beats;
    channel_z[n] = erased ? 0 : sector->hd[n];
    channel_r[n * 16] = 0;
    for (eta = 1; eta < 16; eta++) {
      int value = erased ? 0 : sector->rel[n * 16 + eta];
      channel_r[n * 16 + eta] = value < cfg->msg_max ? value : cfg->msg_max;
    }
  }

  result->retry = 0;
  if (plain_syndrome(code, channel_z) == 0) {
    result->iterations = 0;
    result->converged = 1;
    result->unsatisfied = 0;
    memcpy(result->hd, channel_z, (size_t)code->n);
  } else {
    result->converged =
        plain_attempt(code, cfg, channel_z, channel_r, regs->offset, regs->limit, app, c2v_hd, c2v,
                      result->hd, &result->iterations, &result->unsatisfied);
    if (!result->converged && regs->retry_enable) {
      result->retry = 1;
      result->converged =
          plain_attempt(code, cfg, channel_z, channel_r, regs->retry_offset, regs->retry_limit, app,
                        c2v_hd, c2v, result->hd, &result->iterations, &result->unsatisfied);
    }
  }
  result->changed = 0;
  for (n = 0; n < code->k; n++) result->changed += result->hd[n] != channel_z[n];

  free(channel_z);
  free(channel_r);
  free(app);
  free(c2v_hd);
  free(c2v);
}

/* Fixed-point decoder against the transcription */
static void test_against_plain(int z, int nb_cols, int n_m, int w_m, int kind, double ebn0,
                               int sectors, int limit) {
  brd_code_t code;
  brd_cfg_t cfg;
  brd_sector_t sector;
  brd_result_t result;
  plain_result_t plain;
  brd_decoder_t *decoder;
  brd_regs_t regs;
  brd_rng_t rng;
  brd_channel_t channel = {BRD_KIND_AWGN, 0.0, 2.0, 0, 0};
  char name[128];
  char detail[160] = "";
  int mismatches = 0;
  int failures = 0;
  int trial;

  snprintf(name, sizeof(name), "bit-exact to the plain rules z%d n_m %d w_m %d kind %d %.1f dB", z,
           n_m, w_m, kind, ebn0);
  if (load_code(&code, z, nb_cols) != 0 || brd_code_prepare_encoder(&code) != 0) {
    report(0, name, "code table missing, unreadable or singular");
    return;
  }
  brd_cfg_set(&cfg, 4, n_m, w_m);
  decoder = brd_decoder_new(&code, &cfg);
  brd_sector_alloc(&sector, code.n);
  brd_result_alloc(&result, code.n);
  plain.hd = (uint8_t *)malloc((size_t)code.n);
  channel.kind = kind;
  channel.ebn0_db = ebn0;
  channel.burst_start = code.n / 3;
  channel.burst_length = code.n / 20;
  brd_rng_seed(&rng, (uint64_t)(z * 100 + n_m * 10 + w_m), (uint64_t)kind);

  for (trial = 0; trial < sectors; trial++) {
    brd_regs_default(&regs);
    regs.limit = limit;
    regs.offset = trial % (cfg.msg_max < 5 ? cfg.msg_max + 1 : 5);
    regs.retry_enable = trial % 2;
    regs.retry_offset = (trial + 3) % 4;
    regs.retry_limit = 1 + trial % 4;
    brd_sector_build(&sector, &code, &cfg, &channel, &rng);
    if (trial % 3 == 2) {
      sector.beats = code.n / 2 - 1 - trial;
      sector.length_error = 1;
    }
    brd_decode_fixed(decoder, &sector, &regs, trial, &result);
    plain_decode(&code, &cfg, &sector, &regs, &plain);
    failures += !plain.converged;
    if (result.iterations != plain.iterations || result.converged != plain.converged ||
        result.unsatisfied != plain.unsatisfied || result.changed != plain.changed ||
        result.retry != plain.retry || memcmp(result.hd, plain.hd, (size_t)code.n) != 0) {
      if (mismatches == 0)
        snprintf(detail, sizeof(detail),
                 "sector %d: model %d/%d/%d/%d, rules %d/%d/%d/%d (iterations, converged, "
                 "unsatisfied, changed)",
                 trial, result.iterations, result.converged, result.unsatisfied, result.changed,
                 plain.iterations, plain.converged, plain.unsatisfied, plain.changed);
      mismatches++;
    }
  }
  if (mismatches == 0) snprintf(detail, sizeof(detail), "%d sectors, %d failed", sectors, failures);
  report(mismatches == 0, name, detail);
  if (mismatches == 0) printf("     %s\n", detail);

  free(plain.hd);
  brd_result_free(&result);
  brd_sector_free(&sector);
  brd_decoder_free(decoder);
  brd_code_free(&code);
}

/* DPI layer round trip */
static void test_dpi(void) {
  char path[512];
  svBitVecVal beat[6];
  int rel[15];
  int hd;
  int iterations;
  int converged;
  int unsatisfied;
  int changed;
  int retry;
  int length_error;
  int ok;
  int beats;

  snprintf(path, sizeof(path), "%s/code_z32_c30.txt", cfg_dir);
  printf("     the DPI test refuses a wrong size and an illegal offset on purpose\n");
  fflush(stdout);
  ok = brd_model_init(path, 32, 8, 30, 6, 6) == 0;
  ok &= brd_model_init(path, 304, 16, 30, 6, 6) != 0;
  ok &= brd_model_init(path, 32, 8, 30, 6, 6) == 0;
  ok &= brd_model_beats_in() == 480 && brd_model_beats_out() == 55;
  ok &= brd_model_build(3, BRD_SECTOR_AWGN, 42, 4.0, 2.0, 0, 0) == 0;
  brd_model_input_beat(3, 10, beat);
  brd_model_get_symbol(3, 21, &hd, rel);
  ok &= (int)((beat[3] >> 0) & 0xF) == hd && (int)((beat[3] >> 4) & 0x3F) == rel[0];
  brd_model_set_input_beat(3, 10, beat);
  beats = brd_model_decode(3, 2, 20, 0, 1, 20, 0xCAFE);
  ok &= beats == 55;
  brd_model_result(3, &iterations, &converged, &unsatisfied, &changed, &retry, &length_error);
  ok &= (brd_model_output_beat(3, 54) & 0xFFFF) == 0xCAFE;
  ok &= (int)((brd_model_output_beat(3, 54) >> 16) & 0x1F) == iterations;
  ok &= brd_model_trace_unsatisfied(3, iterations) == unsatisfied;
  ok &= brd_model_decode(3, 99, 20, 0, 1, 20, 0) < 0;
  brd_model_set_framing(3, 100, 1);
  ok &= brd_model_decode(3, 2, 20, 0, 1, 20, 1) == 55;
  brd_model_result(3, &iterations, &converged, &unsatisfied, &changed, &retry, &length_error);
  ok &= length_error == 1 && brd_model_hd(3, 300) >= 0;
  report(ok, "DPI entry points round trip", "an entry point misbehaved");
}

int main(int argc, char **argv) {
  if (argc > 1) cfg_dir = argv[1];

  test_gf();
  test_rng();
  test_status_format();
  test_encoder(304, 30);
  test_encoder(4, 4);
  test_encoder(8, 30);
  test_sectors();
  test_small(8, 6, 6, 5.0);
  test_small(48, 4, 5, 5.0);
  test_small(32, 10, 7, 5.0);
  test_against_plain(8, 30, 6, 6, BRD_KIND_AWGN, 5.5, 40, 8);
  test_against_plain(16, 30, 4, 5, BRD_KIND_AWGN, 4.5, 40, 8);
  test_against_plain(24, 30, 10, 7, BRD_KIND_TIE, 5.5, 40, 8);
  test_against_plain(48, 30, 5, 6, BRD_KIND_BURST, 7.0, 30, 8);
  test_against_plain(4, 4, 4, 6, BRD_KIND_AWGN, 4.0, 60, 5);
  test_against_plain(304, 30, 6, 6, BRD_KIND_AWGN, 4.2, 2, 6);
  test_against_plain(304, 30, 6, 6, BRD_KIND_TIE, 4.5, 1, 6);
  test_dpi();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
