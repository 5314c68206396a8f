/* DPI-C layer of the detector model: parameter sets and numbered sector buffers */
#include "brd_det_dpi.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_det_model.h"

#define STREAM_CHANNEL 0xDE7C
#define STREAM_TRAIN 0xDE7A

typedef struct {
  int capacity;
  int count;
  uint8_t *bits;
  int16_t *samples;
  int symbols;
  uint8_t *hd;
  uint8_t *rel;
  int64_t *alpha;
  int64_t *beta;
} det_slot_t;

static brd_det_cfg_t det_cfg;
static int det_ready;
static brd_det_params_t det_params[BRD_DET_PARAM_SETS];
static brd_det_float_params_t det_float_params[BRD_DET_PARAM_SETS];
static det_slot_t det_slots[BRD_DET_SLOTS];

static void release_slot(det_slot_t *entry) {
  free(entry->bits);
  free(entry->samples);
  free(entry->hd);
  free(entry->rel);
  free(entry->alpha);
  free(entry->beta);
  memset(entry, 0, sizeof(*entry));
}

static int ready(const char *caller) {
  if (!det_ready) fprintf(stderr, "brd_det: %s before brd_det_dpi_config\n", caller);
  return det_ready;
}

static det_slot_t *get_slot(int slot, const char *caller) {
  if (!ready(caller)) return NULL;
  if (slot < 0 || slot >= BRD_DET_SLOTS) {
    fprintf(stderr, "brd_det: %s of slot %d, slots are 0 to %d\n", caller, slot,
            BRD_DET_SLOTS - 1);
    return NULL;
  }
  return &det_slots[slot];
}

static int valid_set(int set, const char *caller) {
  if (!ready(caller)) return 0;
  if (set < 0 || set >= BRD_DET_PARAM_SETS) {
    fprintf(stderr, "brd_det: %s of parameter set %d, sets are 0 to %d\n", caller, set,
            BRD_DET_PARAM_SETS - 1);
    return 0;
  }
  return 1;
}

/* Room for samples 0 to size - 1, new bits and samples zero */
static int reserve(det_slot_t *entry, int size) {
  int capacity = entry->capacity;
  uint8_t *bits;
  int16_t *samples;

  if (size <= capacity) return 0;
  if (capacity < det_cfg.n_bits) capacity = det_cfg.n_bits;
  while (capacity < size) capacity *= 2;
  bits = (uint8_t *)realloc(entry->bits, (size_t)capacity);
  if (!bits) return -1;
  entry->bits = bits;
  samples = (int16_t *)realloc(entry->samples, (size_t)capacity * sizeof(int16_t));
  if (!samples) return -1;
  entry->samples = samples;
  memset(entry->bits + entry->capacity, 0, (size_t)(capacity - entry->capacity));
  memset(entry->samples + entry->capacity, 0,
         (size_t)(capacity - entry->capacity) * sizeof(int16_t));
  entry->capacity = capacity;
  return 0;
}

/* Configuration and parameter sets */
int brd_det_dpi_config(int sample_w, int w, int a, int e, int n_bits, int bm_shift, int bm_max,
                       int pm_w) {
  int index;

  for (index = 0; index < BRD_DET_SLOTS; index++) release_slot(&det_slots[index]);
  det_ready = 0;
  if (brd_det_cfg_set(&det_cfg, sample_w, w, a, e, n_bits, bm_shift, bm_max, pm_w) != 0) {
    fprintf(stderr,
            "brd_det: illegal configuration SAMPLE_W %d W %d A %d E %d N_BITS %d BM_SHIFT %d "
            "BM_MAX %d PM_W %d\n",
            sample_w, w, a, e, n_bits, bm_shift, bm_max, pm_w);
    return -1;
  }
  for (index = 0; index < BRD_DET_PARAM_SETS; index++) {
    brd_det_params_reset(&det_params[index]);
    memset(&det_float_params[index], 0, sizeof(brd_det_float_params_t));
  }
  det_ready = 1;
  return 0;
}

void brd_det_dpi_param_word(int set, int offset, int word) {
  int status;

  if (!valid_set(set, "brd_det_dpi_param_word")) return;
  status = brd_det_params_write(&det_params[set], offset, (uint32_t)word);
  if (status == BRD_DET_REG_UNMAPPED)
    fprintf(stderr, "brd_det: no parameter register at 0x%03X\n", (unsigned)offset & 0xFFFu);
  else if (status == BRD_DET_REG_ILLEGAL)
    fprintf(stderr, "brd_det: illegal word 0x%08X at 0x%03X is refused\n", (unsigned)word,
            (unsigned)offset & 0xFFFu);
}

int brd_det_dpi_param_read(int set, int offset) {
  uint32_t word = 0;

  if (!valid_set(set, "brd_det_dpi_param_read")) return 0;
  if (brd_det_params_read(&det_params[set], offset, &word) != BRD_DET_REG_OK)
    fprintf(stderr, "brd_det: no parameter register at 0x%03X\n", (unsigned)offset & 0xFFFu);
  return (int)word;
}

int brd_det_dpi_train(int set, int seed, int snr_centi_db, int alike) {
  brd_det_channel_t channel;
  brd_det_train_opts_t opts;
  brd_rng_t rng;

  if (!valid_set(set, "brd_det_dpi_train")) return -1;
  brd_det_channel_default(&channel, det_cfg.sample_w, (double)snr_centi_db / 100.0);
  brd_det_train_opts_default(&opts);
  opts.alike = alike != 0;
  brd_rng_seed(&rng, (uint64_t)(uint32_t)seed, STREAM_TRAIN);
  if (brd_det_train(&det_cfg, &channel, &opts, &rng, &det_float_params[set], &det_params[set]) !=
      0)
    return -1;
  return 0;
}

int brd_det_dpi_train_slots(int set, int first_slot, int slots, int n_bits) {
  const int16_t *samples[BRD_DET_SLOTS];
  const uint8_t *bits[BRD_DET_SLOTS];
  brd_det_train_opts_t opts;
  int index;

  if (!valid_set(set, "brd_det_dpi_train_slots")) return -1;
  if (first_slot < 0 || slots < 1 || first_slot + slots > BRD_DET_SLOTS) {
    fprintf(stderr, "brd_det: training on slots %d to %d, slots are 0 to %d\n", first_slot,
            first_slot + slots - 1, BRD_DET_SLOTS - 1);
    return -1;
  }
  for (index = 0; index < slots; index++) {
    const det_slot_t *entry = &det_slots[first_slot + index];
    if (entry->count < n_bits) {
      fprintf(stderr, "brd_det: training on %d bits of slot %d, which holds %d\n", n_bits,
              first_slot + index, entry->count);
      return -1;
    }
    samples[index] = entry->samples;
    bits[index] = entry->bits;
  }

  brd_det_train_opts_default(&opts);
  if (brd_det_train_samples(&opts, samples, bits, slots, n_bits, &det_float_params[set]) != 0)
    return -1;
  brd_det_quantize(&det_cfg, &opts, &det_float_params[set], &det_params[set]);
  return 0;
}

/* Sector buffers */
int brd_det_dpi_channel(int slot, int seed, int snr_centi_db, int n_bits, int kind) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_channel");
  brd_det_channel_t channel;
  brd_rng_t rng;
  int k;

  if (!entry) return -1;
  if (n_bits < 1 || kind < BRD_DET_RANDOM || kind > BRD_DET_ASPERITY) {
    fprintf(stderr, "brd_det: channel of %d bits, kind %d\n", n_bits, kind);
    return -1;
  }
  if (reserve(entry, n_bits) != 0) return -1;
  entry->count = n_bits;
  entry->symbols = 0;

  brd_rng_seed(&rng, (uint64_t)(uint32_t)seed, STREAM_CHANNEL);
  if (kind != BRD_DET_GIVEN) {
    for (k = 0; k < n_bits; k++) entry->bits[k] = (uint8_t)(brd_rng_next(&rng) >> 63);
  }
  brd_det_channel_default(&channel, det_cfg.sample_w, (double)snr_centi_db / 100.0);
  brd_det_channel_run(&channel, entry->bits, n_bits, &rng, entry->samples);
  if (kind == BRD_DET_ASPERITY) {
    for (k = n_bits / 4; k < n_bits / 2; k++)
      entry->samples[k] = (int16_t)brd_det_sample_max(&det_cfg);
  }
  return 0;
}

void brd_det_dpi_set_bit(int slot, int k, int bit) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_set_bit");

  if (!entry || k < 0 || reserve(entry, k + 1) != 0) return;
  entry->bits[k] = (uint8_t)(bit & 1);
  if (entry->count < k + 1) entry->count = k + 1;
}

void brd_det_dpi_set_sample(int slot, int k, int value) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_set_sample");

  if (!entry || k < 0 || reserve(entry, k + 1) != 0) return;
  if (value < brd_det_sample_min(&det_cfg) || value > brd_det_sample_max(&det_cfg))
    fprintf(stderr, "brd_det: sample %d does not fit SAMPLE_W %d\n", value, det_cfg.sample_w);
  value &= (1 << det_cfg.sample_w) - 1;
  if (value > brd_det_sample_max(&det_cfg)) value -= 1 << det_cfg.sample_w;
  entry->samples[k] = (int16_t)value;
  if (entry->count < k + 1) entry->count = k + 1;
}

int brd_det_dpi_sample(int slot, int k) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_sample");

  if (!entry || k < 0 || k >= entry->count) {
    fprintf(stderr, "brd_det: sample %d of slot %d is not set\n", k, slot);
    return 0;
  }
  return entry->samples[k];
}

int brd_det_dpi_bit(int slot, int k) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_bit");

  if (!entry || k < 0 || k >= entry->count) return -1;
  return entry->bits[k];
}

/* Detection and expected output */
int brd_det_dpi_detect(int slot, int set, int n_samples) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_detect");
  int symbols;

  if (!entry || !valid_set(set, "brd_det_dpi_detect")) return -1;
  if (n_samples < 8 || n_samples % 8 != 0 || n_samples > entry->count) {
    fprintf(stderr, "brd_det: detect of %d samples in slot %d, which holds %d\n", n_samples, slot,
            entry->count);
    return -1;
  }
  symbols = n_samples / 4;
  free(entry->hd);
  free(entry->rel);
  free(entry->alpha);
  free(entry->beta);
  entry->symbols = 0;
  entry->hd = (uint8_t *)malloc((size_t)symbols);
  entry->rel = (uint8_t *)malloc((size_t)symbols * BRD_DET_NUM_DEV);
  entry->alpha = (int64_t *)malloc((size_t)symbols * BRD_DET_STATES * sizeof(int64_t));
  entry->beta = (int64_t *)malloc((size_t)symbols * BRD_DET_STATES * sizeof(int64_t));
  if (!entry->hd || !entry->rel || !entry->alpha || !entry->beta) return -1;
  if (brd_det_detect_fixed_metrics(&det_cfg, &det_params[set], entry->samples, n_samples,
                                   BRD_DET_WINDOWED, BRD_DET_MODULO, entry->hd, entry->rel, NULL,
                                   entry->alpha, entry->beta) != 0)
    return -1;
  entry->symbols = symbols;
  return n_samples / BRD_DET_SAMPLES_PER_BEAT;
}

void brd_det_dpi_beat(int slot, int b, int *words) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_beat");
  uint32_t packed[BRD_DET_WORDS_PER_BEAT];
  int index;

  memset(packed, 0, sizeof(packed));
  if (entry && (b < 0 || 2 * b >= entry->symbols))
    fprintf(stderr, "brd_det: beat %d of slot %d was not detected\n", b, slot);
  else if (entry)
    brd_det_pack_beat(entry->hd, entry->rel, entry->symbols, b, packed);
  for (index = 0; index < BRD_DET_WORDS_PER_BEAT; index++) words[index] = (int)packed[index];
}

void brd_det_dpi_symbol(int slot, int m, int *hd, int *rel) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_symbol");
  int eta;

  *hd = 0;
  for (eta = 0; eta < BRD_DET_NUM_DEV; eta++) rel[eta] = 0;
  if (!entry) return;
  if (m < 0 || m >= entry->symbols) {
    fprintf(stderr, "brd_det: symbol %d of slot %d was not detected\n", m, slot);
    return;
  }
  *hd = entry->hd[m];
  for (eta = 0; eta < BRD_DET_NUM_DEV; eta++) rel[eta] = entry->rel[m * BRD_DET_NUM_DEV + eta];
}

void brd_det_dpi_metrics(int slot, int m, int *alpha, int *beta) {
  det_slot_t *entry = get_slot(slot, "brd_det_dpi_metrics");
  int s;

  for (s = 0; s < BRD_DET_STATES; s++) {
    alpha[s] = 0;
    beta[s] = 0;
  }
  if (!entry) return;
  if (m < 0 || m >= entry->symbols) {
    fprintf(stderr, "brd_det: metrics of symbol %d of slot %d, which was not detected\n", m, slot);
    return;
  }
  for (s = 0; s < BRD_DET_STATES; s++) {
    alpha[s] = (int)entry->alpha[m * BRD_DET_STATES + s];
    beta[s] = (int)entry->beta[m * BRD_DET_STATES + s];
  }
}
