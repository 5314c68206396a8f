/* Self-tests of the equalizer model */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_eq_dpi.h"
#include "brd_eq_model.h"

#define STREAM_TEST 0xE0E5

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

/* Interpolator table from its formula */
static void test_interp_table(void) {
  static const int taps_list[3] = {4, 6, 8};
  char detail[160] = "";
  int bad = 0;
  int set;

  for (set = 0; set < 3; set++) {
    int taps = taps_list[set];
    int phase;

    for (phase = 0; phase < BRD_EQ_PHASES; phase++) {
      double weight[8];
      int rounded[8];
      double sum = 0.0;
      int others = 0;
      int largest = 0;
      int t;

      for (t = 0; t < taps; t++) {
        weight[t] = brd_eq_interp_weight(taps, (double)phase / BRD_EQ_PHASES, t);
        sum += weight[t];
      }
      for (t = 0; t < taps; t++) {
        double scaled = weight[t] * 128.0 / sum;
        rounded[t] = (int)(scaled >= 0.0 ? floor(scaled + 0.5) : -floor(-scaled + 0.5));
        if (abs(rounded[t]) > abs(rounded[largest])) largest = t;
      }
      for (t = 0; t < taps; t++)
        if (t != largest) others += rounded[t];
      rounded[largest] = 128 - others;
      for (t = 0; t < 8; t++) {
        int expected = t < taps ? rounded[t] : 0;
        if (brd_eq_interp_table_entry(taps, phase, t) != expected && !bad++)
          snprintf(detail, sizeof(detail), "%d taps, phase %d, tap %d: table %d, formula %d", taps,
                   phase, t, brd_eq_interp_table_entry(taps, phase, t), expected);
      }
    }
  }
  report(bad == 0, "interpolator table against its formula", detail);
}

/* CORDIC on every quadrant and the axes */
static void test_cordic(void) {
  char detail[160] = "";
  int worst = 0;
  int step;

  for (step = 0; step < 256; step++) {
    double turn = (double)step / 256.0 + 1.0 / 1024.0;
    double radius = step % 2 ? 1500.0 : 90.0;
    int64_t i_sum = (int64_t)floor(radius * cos(2.0 * 3.14159265358979323846 * turn) + 0.5);
    int64_t q_sum = (int64_t)floor(radius * sin(2.0 * 3.14159265358979323846 * turn) + 0.5);
    double exact = atan2((double)q_sum, (double)i_sum) / (2.0 * 3.14159265358979323846) * 4096.0;
    int got = brd_eq_cordic(i_sum, q_sum);
    int error = (int)fabs(fmod(got - exact + 6144.0, 4096.0) - 2048.0);

    if (error > worst) {
      worst = error;
      snprintf(detail, sizeof(detail), "(%lld, %lld) gives %d, exact %.1f", (long long)i_sum,
               (long long)q_sum, got, exact);
    }
  }
  report(worst <= 4, "CORDIC within 4 units in all four quadrants", detail);
  report(brd_eq_cordic(1000, 0) <= 2 && brd_eq_cordic(0, 1000) >= 1022 &&
             brd_eq_cordic(0, 1000) <= 1026 && abs(brd_eq_cordic(-1000, 0) - 2048) <= 2 &&
             abs(brd_eq_cordic(0, -1000) - 3072) <= 2,
         "CORDIC on the axes", "an axis is off by more than 2 units");
}

/* FDTS/DF against an exhaustive search written out separately */
static void test_fdts(void) {
  brd_rng_t rng;
  char detail[160] = "";
  int bad = 0;
  int trial;

  brd_rng_seed(&rng, 5, STREAM_TEST);
  for (trial = 0; trial < 200000; trial++) {
    int target[3];
    double y[3];
    int a1 = (brd_rng_next(&rng) >> 63) ? 1 : -1;
    int a2 = (brd_rng_next(&rng) >> 63) ? 1 : -1;
    double best_one = 1e300;
    double best_zero = 1e300;
    int b0;
    int b1;
    int b2;
    int i;

    for (i = 0; i < 3; i++) target[i] = (int)(brd_rng_next(&rng) >> 59) - 8 + (i == 1 ? 30 : 15);
    for (i = 0; i < 3; i++) y[i] = (double)((int)(brd_rng_next(&rng) >> 56) - 128);
    if (trial % 4 == 0) y[1] = y[0];
    for (b0 = 0; b0 < 2; b0++)
      for (b1 = 0; b1 < 2; b1++)
        for (b2 = 0; b2 < 2; b2++) {
          int bits[5] = {a2, a1, 2 * b0 - 1, 2 * b1 - 1, 2 * b2 - 1};
          double metric = 0.0;
          int k;
          for (k = 2; k < 5; k++) {
            double e = y[k - 2] - (target[0] * bits[k] + target[1] * bits[k - 1] + target[2] * bits[k - 2]);
            metric += e * e;
          }
          if (b0 && metric < best_one) best_one = metric;
          if (!b0 && metric < best_zero) best_zero = metric;
        }
    if (brd_eq_fdts(y, a1, a2, target) != (best_one < best_zero) && !bad++)
      snprintf(detail, sizeof(detail), "trial %d: y %g %g %g", trial, y[0], y[1], y[2]);
  }
  report(bad == 0, "FDTS/DF against exhaustive search", detail);
}

/* One read from the channel, with the MMSE set loaded */
typedef struct {
  int found;
  int aligned;
  int errors;
  double rms;
  double worst;
  int k_end;
} outcome_t;

static outcome_t channel_read(const brd_eq_cfg_t *cfg, brd_eq_params_t *params, double t,
                              double snr_db, int seed, int arith, int data_bits,
                              brd_eq_read_t *read, int *coef) {
  brd_eq_channel_t channel;
  brd_eq_channel_read_t written;
  brd_eq_live_t live;
  brd_rng_t rng;
  outcome_t outcome;
  double sum = 0.0;
  int i;

  memset(&outcome, 0, sizeof(outcome));
  memset(&written, 0, sizeof(written));
  brd_eq_channel_default(&channel, cfg, t, snr_db);
  channel.data_bits = data_bits;
  brd_rng_seed(&rng, (uint64_t)seed, STREAM_TEST + 1);
  if (brd_eq_channel_run(&channel, &rng, &written) != 0) return outcome;
  brd_eq_live_reset(cfg, &live);
  brd_eq_run(cfg, params, &live, arith, written.adc, written.adc_beats, 0, 1, coef, read);
  outcome.found = read->found;
  outcome.k_end = read->k_end;
  if (read->found && read->data > 4) {
    for (i = 0; i < read->data - 2; i++) {
      double ideal = brd_eq_ideal_value(params->target, written.bits, written.data_start + i);
      double error = read->out[i] - ideal;
      sum += error * error;
      if (fabs(error) > outcome.worst) outcome.worst = fabs(error);
      outcome.errors += read->decision[read->k_end + 1 + i] != written.bits[written.data_start + i];
    }
    outcome.rms = sqrt(sum / (read->data - 2));
    outcome.aligned = outcome.errors * 20 < read->data;
  }
  brd_eq_channel_free(&written);
  return outcome;
}

static void test_clean_read(void) {
  brd_eq_cfg_t cfg;
  brd_eq_params_t params;
  brd_eq_read_t read;
  outcome_t outcome;
  int coef[BRD_EQ_N_TAPS_MAX];
  char detail[160];

  brd_eq_cfg_default(&cfg);
  brd_eq_params_default(&cfg, &params);
  brd_eq_read_init(&read);
  brd_eq_mmse_coef(&cfg, 2.0, 60.0, 0.5, coef);
  outcome = channel_read(&cfg, &params, 1.0, 200.0, 1, BRD_EQ_FIXED, cfg.n_bits, &read, coef);
  snprintf(detail, sizeof(detail), "found %d, %d decision errors, RMS %.2f LSB, worst %.0f LSB",
           outcome.found, outcome.errors, outcome.rms, outcome.worst);
  report(outcome.found && outcome.errors == 0 && read.data == cfg.n_bits &&
             read.out_beats == cfg.n_bits / 8 && outcome.rms < 3.0 && outcome.worst <= 12.0,
         "noiseless read at T = 1 finds its mark and gives the target values", detail);
  brd_eq_read_free(&read);
}

/* Lock at the offsets and the ends of the T range */
static void test_lock(void) {
  static const double freqs[3] = {1.0, 983040.0 / 1048576.0, 1114112.0 / 1048576.0};
  static const double offsets[3] = {-0.002, 0.0, 0.002};
  brd_eq_cfg_t cfg;
  brd_eq_params_t params;
  brd_eq_read_t read;
  int coef[BRD_EQ_N_TAPS_MAX];
  int f;
  int o;

  brd_eq_cfg_default(&cfg);
  brd_eq_params_default(&cfg, &params);
  brd_eq_read_init(&read);
  brd_eq_mmse_coef(&cfg, 2.0, 60.0, 0.5, coef);
  for (f = 0; f < 3; f++) {
    params.freq_init = (int)floor(freqs[f] * 1048576.0 + 0.5);
    for (o = 0; o < 3; o++) {
      double t = freqs[f] * (1.0 + offsets[o]);
      char name[120];
      char detail[160] = "";
      int good = 0;
      int seed;

      if (t < 0.9375 || t > 1.0625) continue;
      for (seed = 0; seed < 8; seed++) {
        outcome_t outcome = channel_read(&cfg, &params, t, 30.0, 100 + seed, BRD_EQ_FIXED, 4096, &read, coef);
        if (outcome.found && outcome.aligned)
          good++;
        else if (!detail[0])
          snprintf(detail, sizeof(detail), "seed %d: found %d, %d decision errors", 100 + seed,
                   outcome.found, outcome.errors);
      }
      snprintf(name, sizeof(name), "8 reads at T = %.4f, FREQ_INIT %d, 30 dB lock and find the mark", t,
               params.freq_init);
      report(good == 8, name, detail);
    }
  }
  brd_eq_read_free(&read);
}

static void test_float_fixed(void) {
  brd_eq_cfg_t cfg;
  brd_eq_params_t params;
  brd_eq_read_t fixed;
  brd_eq_read_t floating;
  outcome_t a;
  outcome_t b;
  int coef[BRD_EQ_N_TAPS_MAX];
  double sum = 0.0;
  double worst = 0.0;
  char detail[160];
  int i;

  brd_eq_cfg_default(&cfg);
  brd_eq_params_default(&cfg, &params);
  brd_eq_read_init(&fixed);
  brd_eq_read_init(&floating);
  brd_eq_mmse_coef(&cfg, 2.0, 60.0, 0.5, coef);
  a = channel_read(&cfg, &params, 1.001, 200.0, 7, BRD_EQ_FIXED, 8192, &fixed, coef);
  b = channel_read(&cfg, &params, 1.001, 200.0, 7, BRD_EQ_FLOAT, 8192, &floating, coef);
  if (a.found && b.found && a.k_end == b.k_end) {
    for (i = 0; i < fixed.data; i++) {
      double difference = fixed.out[i] - floating.out[i];
      sum += difference * difference;
      if (fabs(difference) > worst) worst = fabs(difference);
    }
    sum = sqrt(sum / fixed.data);
  }
  snprintf(detail, sizeof(detail), "marks at %d and %d, RMS difference %.2f LSB, worst %.2f LSB",
           a.k_end, b.k_end, sum, worst);
  report(a.found && b.found && a.k_end == b.k_end && sum < 1.5 && worst < 6.0,
         "float and fixed modes agree on a noiseless read", detail);
  brd_eq_read_free(&fixed);
  brd_eq_read_free(&floating);
}

/* Register file */
static void test_registers(void) {
  int data = 0;
  int ok = 1;
  char detail[160] = "";

#define EXPECT(cond, text)                                                \
  do {                                                                    \
    if (!(cond) && ok) {                                                  \
      ok = 0;                                                             \
      snprintf(detail, sizeof(detail), "%s", text);                       \
    }                                                                     \
  } while (0)

  brd_eq_dpi_open(7, 8, 10, 6, 36480);
  EXPECT(brd_eq_dpi_read(0x000, &data) == 0 && data == 0x42444551, "ID");
  EXPECT(brd_eq_dpi_read(0x014, &data) == 0 && data == 0x142814, "TARGET reset");
  EXPECT(brd_eq_dpi_read(0x024, &data) == 0 && data == (1100 << 16 | 32), "SYNC_CTRL reset");
  EXPECT(brd_eq_dpi_read(0x02C, &data) == 0 && data == 5584, "READ_BEATS_MAX reset");
  EXPECT(brd_eq_dpi_read(0x110, &data) == 0 && data == 364, "COEF[4] reset");
  EXPECT(brd_eq_dpi_read(0x210, &data) == 0 && data == 364, "COEF_LIVE[4] reset");
  EXPECT(brd_eq_dpi_read(0x10C, &data) == 0 && data == 71, "COEF[3] reset");
  EXPECT(brd_eq_dpi_read(0x108, &data) == 0 && data == 0x390, "COEF[2] reset");
  EXPECT(brd_eq_dpi_read(0x040, &data) == 0 && data == 0x100000, "FINAL_T reset");
  EXPECT(brd_eq_dpi_read(0x004, &data) == 0 && data == 0, "CTRL reads 0");
  EXPECT(brd_eq_dpi_read(0x002, &data) == 1 && data == 0, "unaligned read");
  EXPECT(brd_eq_dpi_read(0x128, &data) == 1, "COEF[10] is unmapped at N_TAPS 10");
  EXPECT(brd_eq_dpi_read(0x048, &data) == 1, "0x048 is unmapped");
  EXPECT(brd_eq_dpi_write(0x000, 0, 15) == 1, "write to ID");
  EXPECT(brd_eq_dpi_write(0x030, 0, 15) == 1, "write to READ_COUNT");
  EXPECT(brd_eq_dpi_write(0x00C, 983039, 15) == 1, "FREQ_INIT below range");
  EXPECT(brd_eq_dpi_write(0x00C, 1114113, 15) == 1, "FREQ_INIT above range");
  EXPECT(brd_eq_dpi_write(0x00C, 983040, 15) == 0, "FREQ_INIT at the low end");
  EXPECT(brd_eq_dpi_write(0x00C, 0, 4) == 1, "strobed byte makes FREQ_INIT illegal");
  EXPECT(brd_eq_dpi_read(0x00C, &data) == 0 && data == 983040, "refused write changes nothing");
  EXPECT(brd_eq_dpi_write(0x010, 0x80000000, 15) == 1, "LOOP_GAIN bit 31");
  EXPECT(brd_eq_dpi_write(0x010, 0x1F1F1F1F, 15) == 0, "LOOP_GAIN all paths off");
  EXPECT(brd_eq_dpi_write(0x018, 0x00000211, 15) == 1, "ZPS_BEATS above 16");
  EXPECT(brd_eq_dpi_write(0x018, 0x00000205, 15) == 1, "ZPS_BEATS above 2^ZPS_GAP_LOG2");
  EXPECT(brd_eq_dpi_write(0x018, 0x00000204, 15) == 0, "ZPS_BEATS equal to 2^ZPS_GAP_LOG2");
  EXPECT(brd_eq_dpi_write(0x01C, 0x00000018, 15) == 1, "SYNC_BEATS of 0");
  EXPECT(brd_eq_dpi_write(0x024, 0x00010002, 15) == 1, "SM_LEN of 2");
  EXPECT(brd_eq_dpi_write(0x024, 0x00000020, 15) == 1, "SYNC_THRESH of 0");
  EXPECT(brd_eq_dpi_write(0x028, 0x00001000, 15) == 1, "LMS bit 12");
  EXPECT(brd_eq_dpi_write(0x02C, 0, 15) == 1, "READ_BEATS_MAX of 0");
  EXPECT(brd_eq_dpi_write(0x100, 0x400, 15) == 1, "COEF bit 10");
  EXPECT(brd_eq_dpi_write(0x100, 0x3FF, 15) == 0, "COEF of -1");
  EXPECT(brd_eq_dpi_write(0x100, 0x155, 2) == 0 && brd_eq_dpi_read(0x100, &data) == 0 &&
             data == 0x1FF,
         "byte strobes keep the low byte");
  EXPECT(brd_eq_dpi_write(0x004, 4, 15) == 1, "CTRL bit 2");
  EXPECT(brd_eq_dpi_write(0x004, 1, 15) == 0 && brd_eq_dpi_read(0x008, &data) == 0 && data == 1,
         "COEF_LOAD pending in STATUS");
  EXPECT(brd_eq_dpi_write(0x004, 0x101, 14) == 1 && brd_eq_dpi_write(0x004, 1, 14) == 0, "CTRL strobes");
  EXPECT(brd_eq_dpi_start(0, 1) == 0 && brd_eq_dpi_read(0x008, &data) == 0 && data == 0,
         "a first beat takes the pending load");
  brd_eq_dpi_reset();
  EXPECT(brd_eq_dpi_read(0x00C, &data) == 0 && data == 0x100000, "reset restores FREQ_INIT");
  brd_eq_dpi_open(6, 6, 6, 4, 64);
  EXPECT(brd_eq_dpi_read(0x014, &data) == 0 && data == (5 | 10 << 8 | 5 << 16), "TARGET at OUT_W 6");
  EXPECT(brd_eq_dpi_read(0x024, &data) == 0 && data == (275 << 16 | 32), "SYNC_THRESH at OUT_W 6");
  EXPECT(brd_eq_dpi_read(0x02C, &data) == 0 && data == 1032, "READ_BEATS_MAX at N_BITS 64");
  EXPECT(brd_eq_dpi_read(0x208, &data) == 0 && data == 364, "COEF_LIVE[2] at N_TAPS 6");
  EXPECT(brd_eq_dpi_read(0x200, &data) == 0 && data == (uint32_t)-112, "COEF_LIVE[0] at N_TAPS 6");
  EXPECT(brd_eq_dpi_read(0x118, &data) == 1, "COEF[6] is unmapped at N_TAPS 6");
#undef EXPECT
  report(ok, "register file, reset values, strobes and PSLVERR", detail);
}

/* Default model with an MMSE set in the shadow and COEF_LOAD pending */
static void open_with_mmse(double snr_db, int *coef) {
  int i;

  brd_eq_dpi_open(7, 8, 10, 6, 36480);
  brd_eq_dpi_mmse(2.0, snr_db, 0.5, coef);
  for (i = 0; i < 10; i++) brd_eq_dpi_write(0x100 + 4 * i, coef[i] & 0x3FF, 15);
  brd_eq_dpi_write(0x004, 1, 15);
}

/* Reads through the DPI layer: counters, readback, sync miss and short read */
static void test_dpi_reads(void) {
  int coef[BRD_EQ_TAPS_MAX];
  int words[BRD_EQ_OUT_WORDS];
  int samples[8];
  int last = 0;
  int tag = 0;
  int data = 0;
  int ok = 1;
  char detail[160] = "";
  int beats;

  open_with_mmse(60.0, coef);

  /* Full read */
  beats = brd_eq_dpi_channel(0, 11, 1.0, 2.0, 40.0, 0.5, -1, 36480, 64, 0, 1);
  brd_eq_dpi_start(0, 0x1234);
  if (brd_eq_dpi_run(0, beats, 0) != 4560) {
    ok = 0;
    snprintf(detail, sizeof(detail), "full read gives no full sector");
  }
  brd_eq_dpi_out_beat(0, 4559, samples, &last, &tag);
  if (ok && (!last || tag != 0x1234)) {
    ok = 0;
    snprintf(detail, sizeof(detail), "last beat has tlast %d, tag 0x%04X", last, tag);
  }
  brd_eq_dpi_latch(0);
  brd_eq_dpi_count(0);
  brd_eq_dpi_read(0x040, &data);
  if (ok && abs(data - 0x100000) > 200) {
    ok = 0;
    snprintf(detail, sizeof(detail), "FINAL_T 0x%06X", data);
  }
  brd_eq_dpi_read(0x210, &data);
  if (ok && data != coef[4]) {
    ok = 0;
    snprintf(detail, sizeof(detail), "COEF_LIVE[4] %d, loaded %d", data, coef[4]);
  }

  /* Sync miss */
  beats = brd_eq_dpi_channel(1, 12, 1.0, 2.0, 40.0, 0.5, -1, 36480, 64, 0, 0);
  brd_eq_dpi_start(1, 0x55);
  if (ok && brd_eq_dpi_run(1, beats, 0) != 1) {
    ok = 0;
    snprintf(detail, sizeof(detail), "read without a mark gives more than one beat");
  }
  brd_eq_dpi_latch(1);
  brd_eq_dpi_count(1);

  /* Short read, closed as a length error */
  beats = brd_eq_dpi_channel(2, 13, 1.0, 2.0, 40.0, 0.5, 0, 36480, 64, 320, 1);
  brd_eq_dpi_write(0x02C, 320, 15);
  brd_eq_dpi_start(2, 0x66);
  brd_eq_dpi_run(2, beats, 1);
  brd_eq_dpi_outcome(2, words);
  if (ok && (!words[BRD_EQ_OUT_FOUND] || !words[BRD_EQ_OUT_SHORT] ||
             words[BRD_EQ_OUT_BEATS] != (words[BRD_EQ_OUT_DATA] + 7) / 8)) {
    ok = 0;
    snprintf(detail, sizeof(detail), "short read: found %d, short %d, %d beats for %d samples",
             words[BRD_EQ_OUT_FOUND], words[BRD_EQ_OUT_SHORT], words[BRD_EQ_OUT_BEATS],
             words[BRD_EQ_OUT_DATA]);
  }
  brd_eq_dpi_count(2);
  brd_eq_dpi_count_length();
  brd_eq_dpi_read(0x030, &data);
  ok = ok && data == 2;
  brd_eq_dpi_read(0x034, &data);
  ok = ok && data == 1;
  brd_eq_dpi_read(0x038, &data);
  ok = ok && data == 1;
  brd_eq_dpi_read(0x03C, &data);
  ok = ok && data == 1;
  if (!ok && !detail[0]) snprintf(detail, sizeof(detail), "counters are not 2, 1, 1 and 1");
  brd_eq_dpi_write(0x004, 2, 15);
  brd_eq_dpi_read(0x030, &data);
  ok = ok && data == 0;
  report(ok, "reads through the DPI layer: sector, readback, sync miss, short read, counters", detail);
}

/* LMS holds the main tap and the difference of its neighbours */
static void test_lms_holds(void) {
  int coef[BRD_EQ_TAPS_MAX];
  int before[3];
  int after[3];
  int changed = 0;
  char detail[160];
  int read;
  int i;

  open_with_mmse(20.0, coef);
  brd_eq_dpi_write(0x028, 0x0201, 15);
  for (read = 0; read < 3; read++) {
    int beats = brd_eq_dpi_channel(read, 20 + read, 1.0, 2.0, 20.0, 0.5, -1, 4096, 64, 0, 1);
    brd_eq_dpi_start(read, read);
    brd_eq_dpi_run(read, beats, 0);
    brd_eq_dpi_latch(read);
  }
  for (i = 0; i < 3; i++) {
    brd_eq_dpi_read(0x20C + 4 * i, &after[i]);
    before[i] = coef[3 + i];
  }
  for (i = 0; i < 10; i++) {
    int live;
    brd_eq_dpi_read(0x200 + 4 * i, &live);
    changed += live != coef[i];
  }
  snprintf(detail, sizeof(detail), "taps 3 to 5 went from %d %d %d to %d %d %d, %d taps moved",
           before[0], before[1], before[2], after[0], after[1], after[2], changed);
  report(after[1] == before[1] && abs((after[0] - after[2]) - (before[0] - before[2])) <= 1 &&
             changed > 0,
         "LMS moves the outer taps and holds the main tap and its neighbours' difference", detail);
}

int main(void) {
  test_interp_table();
  test_cordic();
  test_fdts();
  test_registers();
  test_clean_read();
  test_float_fixed();
  test_lock();
  test_dpi_reads();
  test_lms_holds();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
