/* DPI-C layer of the equalizer model: register file, live coefficients and numbered read slots */
#include "brd_eq_dpi.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_eq_model.h"

#define STREAM_CHANNEL 0xE0C0

typedef struct {
  brd_eq_channel_read_t written;
  int capacity; /* beats of written.adc */
  int adc_beats;
  int started;
  int ran;
  int tag;
  brd_eq_params_t params;
  int load;
  int load_coef[BRD_EQ_N_TAPS_MAX];
  brd_eq_read_t read;
  uint8_t *data; /* data bits set for the next channel read */
  int data_count;
} eq_slot_t;

static brd_eq_cfg_t eq_cfg;
static int eq_ready;
static brd_eq_regs_t eq_regs;
static brd_eq_live_t eq_live;
static int eq_preamble_bits = 2048;
static eq_slot_t eq_slots[BRD_EQ_SLOTS];

static eq_slot_t *get_slot(int slot, const char *caller) {
  if (!eq_ready) {
    fprintf(stderr, "brd_eq: %s before brd_eq_dpi_open\n", caller);
    return NULL;
  }
  if (slot < 0 || slot >= BRD_EQ_SLOTS) {
    fprintf(stderr, "brd_eq: %s of slot %d, slots are 0 to %d\n", caller, slot, BRD_EQ_SLOTS - 1);
    return NULL;
  }
  return &eq_slots[slot];
}

static int reserve(eq_slot_t *entry, int beats) {
  int16_t *adc;
  int capacity = entry->capacity < 64 ? 64 : entry->capacity;

  if (beats <= entry->capacity) return 0;
  while (capacity < beats) capacity *= 2;
  adc = (int16_t *)realloc(entry->written.adc, (size_t)capacity * 8 * sizeof(int16_t));
  if (!adc) return -1;
  memset(adc + entry->capacity * 8, 0, (size_t)(capacity - entry->capacity) * 8 * sizeof(int16_t));
  entry->written.adc = adc;
  entry->capacity = capacity;
  return 0;
}

/* Model and registers */
int brd_eq_dpi_open(int adc_w, int out_w, int n_taps, int interp_taps, int n_bits) {
  int index;

  for (index = 0; index < BRD_EQ_SLOTS; index++) {
    brd_eq_channel_free(&eq_slots[index].written);
    brd_eq_read_free(&eq_slots[index].read);
    free(eq_slots[index].data);
    memset(&eq_slots[index], 0, sizeof(eq_slot_t));
  }
  eq_ready = 0;
  if (brd_eq_cfg_set(&eq_cfg, adc_w, out_w, n_taps, interp_taps, n_bits) != 0) {
    fprintf(stderr, "brd_eq: illegal parameters ADC_W %d OUT_W %d N_TAPS %d INTERP_TAPS %d N_BITS %d\n",
            adc_w, out_w, n_taps, interp_taps, n_bits);
    return -1;
  }
  eq_ready = 1;
  eq_preamble_bits = 2048;
  brd_eq_dpi_reset();
  return 0;
}

void brd_eq_dpi_reset(void) {
  int index;

  if (!eq_ready) return;
  brd_eq_regs_reset(&eq_cfg, &eq_regs);
  brd_eq_live_reset(&eq_cfg, &eq_live);
  for (index = 0; index < BRD_EQ_SLOTS; index++) {
    eq_slots[index].started = 0;
    eq_slots[index].ran = 0;
  }
}

int brd_eq_dpi_write(int addr, int data, int strb) {
  if (!eq_ready) return 1;
  return brd_eq_regs_write(&eq_cfg, &eq_regs, addr, (uint32_t)data, strb);
}

int brd_eq_dpi_read(int addr, int *data) {
  uint32_t word = 0;
  int error;

  if (!eq_ready) {
    *data = 0;
    return 1;
  }
  error = brd_eq_regs_read(&eq_cfg, &eq_regs, addr, &word);
  *data = (int)word;
  return error;
}

void brd_eq_dpi_read_open(int open) { eq_regs.read_open = open != 0; }

/* Reads from the channel */
int brd_eq_dpi_channel(int slot, int seed, double t, double pw50, double snr_db,
                       double jitter_share, int gate, int data_bits, int tail, int truncate,
                       int mark) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_channel");
  brd_eq_channel_t channel;
  brd_rng_t rng;

  if (!entry) return -1;
  if (t < 0.5 || t > 2.0 || pw50 <= 0.0 || gate > 255 || data_bits < 0 || tail < 0 ||
      truncate < 0) {
    fprintf(stderr, "brd_eq: channel with T %g, PW50 %g, gate %d, %d data bits, tail %d\n", t,
            pw50, gate, data_bits, tail);
    return -1;
  }
  brd_eq_channel_default(&channel, &eq_cfg, t, snr_db);
  channel.pw50 = pw50;
  channel.jitter_share = jitter_share;
  channel.gate = gate;
  channel.preamble_bits = eq_preamble_bits;
  channel.mark = mark != 0;
  channel.data_bits = data_bits;
  channel.tail_bits = tail;
  channel.truncate_beats = truncate;
  if (entry->data_count >= data_bits && data_bits > 0) channel.data = entry->data;
  brd_rng_seed(&rng, (uint64_t)(uint32_t)seed, STREAM_CHANNEL);
  if (brd_eq_channel_run(&channel, &rng, &entry->written) != 0) return -1;
  entry->capacity = entry->written.adc_beats;
  entry->adc_beats = entry->written.adc_beats;
  entry->ran = 0;
  return entry->adc_beats;
}

int brd_eq_dpi_set_bit(int slot, int k, int value) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_set_bit");
  uint8_t *data;

  if (!entry || k < 0) return -1;
  if (k >= entry->data_count) {
    data = (uint8_t *)realloc(entry->data, (size_t)k + 1);
    if (!data) return -1;
    memset(data + entry->data_count, 0, (size_t)(k + 1 - entry->data_count));
    entry->data = data;
    entry->data_count = k + 1;
  }
  entry->data[k] = (uint8_t)(value & 1);
  return 0;
}

int brd_eq_dpi_preamble(int preamble_bits) {
  if (preamble_bits < 0 || preamble_bits < 256) {
    fprintf(stderr, "brd_eq: a preamble of %d bits does not hold the read gate\n", preamble_bits);
    return -1;
  }
  eq_preamble_bits = preamble_bits;
  return 0;
}

int brd_eq_dpi_adc_beat(int slot, int b, int *samples) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_adc_beat");
  int i;

  for (i = 0; i < 8; i++) samples[i] = 0;
  if (!entry || b < 0 || b >= entry->adc_beats) return -1;
  for (i = 0; i < 8; i++) samples[i] = entry->written.adc[8 * b + i];
  return 0;
}

int brd_eq_dpi_set_adc_beat(int slot, int b, const int *samples) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_set_adc_beat");
  int high = (1 << (eq_cfg.adc_w - 1)) - 1;
  int i;

  if (!entry || b < 0 || reserve(entry, b + 1) != 0) return -1;
  for (i = 0; i < 8; i++) {
    int value = samples[i] & ((1 << eq_cfg.adc_w) - 1);
    if (value > high) value -= 1 << eq_cfg.adc_w;
    entry->written.adc[8 * b + i] = (int16_t)value;
  }
  if (entry->adc_beats < b + 1) entry->adc_beats = b + 1;
  entry->ran = 0;
  return 0;
}

int brd_eq_dpi_adc_beats(int slot) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_adc_beats");

  return entry ? entry->adc_beats : -1;
}

int brd_eq_dpi_bit(int slot, int k) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_bit");
  int index;

  if (!entry || !entry->written.bits || k < 0) return -1;
  index = entry->written.data_start + k;
  if (index >= entry->written.written) return -1;
  return entry->written.bits[index];
}

/* Running a read */
int brd_eq_dpi_start(int slot, int tag) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_start");
  int i;

  if (!entry) return -1;
  brd_eq_regs_params(&eq_regs, &entry->params);
  entry->tag = tag & 0xFFFF;
  entry->load = eq_regs.load_pending;
  for (i = 0; i < eq_cfg.n_taps; i++) {
    int value = (int)(eq_regs.coef[i] & ((1u << BRD_EQ_COEF_W) - 1u));
    entry->load_coef[i] = value >= (1 << (BRD_EQ_COEF_W - 1)) ? value - (1 << BRD_EQ_COEF_W) : value;
  }
  eq_regs.load_pending = 0;
  entry->started = 1;
  entry->ran = 0;
  return 0;
}

int brd_eq_dpi_run(int slot, int beats, int length_error) {
  eq_slot_t *entry = get_slot(slot, "brd_eq_dpi_run");

  if (!entry) return -1;
  if (!entry->started) {
    fprintf(stderr, "brd_eq: run of slot %d before brd_eq_dpi_start\n", slot);
    return -1;
  }
  if (beats < 1 || beats > entry->adc_beats) {
    fprintf(stderr, "brd_eq: run of %d beats in slot %d, which holds %d\n", beats, slot,
            entry->adc_beats);
    return -1;
  }
  if (length_error && beats != entry->params.read_beats_max)
    fprintf(stderr, "brd_eq: length error at %d beats in slot %d, READ_BEATS_MAX is %d\n", beats,
            slot, entry->params.read_beats_max);
  if (brd_eq_run(&eq_cfg, &entry->params, &eq_live, BRD_EQ_FIXED, entry->written.adc, beats,
                 length_error != 0, entry->load, entry->load_coef, &entry->read) != 0)
    return -1;
  entry->started = 0;
  entry->ran = 1;
  return entry->read.out_beats;
}

static eq_slot_t *ran_slot(int slot, const char *caller) {
  eq_slot_t *entry = get_slot(slot, caller);

  if (entry && !entry->ran) {
    fprintf(stderr, "brd_eq: %s of slot %d, which has not run\n", caller, slot);
    return NULL;
  }
  return entry;
}

int brd_eq_dpi_out_beat(int slot, int b, int *samples, int *last, int *tag) {
  eq_slot_t *entry = ran_slot(slot, "brd_eq_dpi_out_beat");
  int i;

  for (i = 0; i < 8; i++) samples[i] = 0;
  *last = 0;
  *tag = 0;
  if (!entry || b < 0 || b >= entry->read.out_beats) return -1;
  for (i = 0; i < 8; i++) samples[i] = (int)entry->read.out[8 * b + i];
  *last = b == entry->read.out_beats - 1;
  *tag = entry->tag;
  return 0;
}

void brd_eq_dpi_outcome(int slot, int *words) {
  eq_slot_t *entry = ran_slot(slot, "brd_eq_dpi_outcome");
  const brd_eq_read_t *read;
  int i;

  for (i = 0; i < BRD_EQ_OUT_WORDS; i++) words[i] = 0;
  if (!entry) return;
  read = &entry->read;
  words[BRD_EQ_OUT_FOUND] = read->found;
  words[BRD_EQ_OUT_BEATS] = read->out_beats;
  words[BRD_EQ_OUT_DATA] = read->data;
  words[BRD_EQ_OUT_SHORT] = read->short_read;
  words[BRD_EQ_OUT_LENGTH_ERROR] = read->length_error;
  words[BRD_EQ_OUT_FORMED] = read->formed;
  words[BRD_EQ_OUT_MARK_BEAT] = read->mark_beat;
  words[BRD_EQ_OUT_K_END] = read->k_end;
  words[BRD_EQ_OUT_LAST_DATA] = read->last_data;
  words[BRD_EQ_OUT_FIRST_GLOBAL] = (int)read->first_global;
}

int brd_eq_dpi_trace(int slot, int m, int64_t *position, int *period, int *timing_error,
                     int *mode, int *last_sample) {
  eq_slot_t *entry = ran_slot(slot, "brd_eq_dpi_trace");

  *position = 0;
  *period = 0;
  *timing_error = 0;
  *mode = BRD_EQ_DRAIN;
  *last_sample = 0;
  if (!entry || m < 0 || m >= entry->read.formed) return -1;
  *position = (int64_t)entry->read.position[m];
  *period = (int)entry->read.period[m];
  *timing_error = (int)entry->read.timing_error[m];
  *mode = entry->read.mode[m];
  *last_sample = entry->read.last_sample[m];
  return 0;
}

void brd_eq_dpi_latch(int slot) {
  eq_slot_t *entry = ran_slot(slot, "brd_eq_dpi_latch");
  const brd_eq_read_t *read;
  int i;

  if (!entry || !entry->read.found) return;
  read = &entry->read;
  for (i = 0; i < eq_cfg.n_taps; i++) eq_regs.coef_live[i] = (int)read->coef_used[i];
  eq_regs.final_t = (uint32_t)read->final_t & 0x1FFFFFu;
  eq_regs.zps_phase = ((uint32_t)(int)read->zps_phase & 0xFFFu) |
                      (((uint32_t)(int)read->zps_delta & 0xFFFu) << 16);
}

void brd_eq_dpi_count(int slot) {
  eq_slot_t *entry = ran_slot(slot, "brd_eq_dpi_count");

  if (!entry) return;
  if (entry->read.found)
    eq_regs.count[BRD_EQ_COUNT_READ]++;
  else
    eq_regs.count[BRD_EQ_COUNT_SYNC_MISS]++;
  if (entry->read.short_read) eq_regs.count[BRD_EQ_COUNT_SHORT]++;
}

/* A length error counts at the read's closing input beat, not with its sector */
void brd_eq_dpi_count_length(void) { eq_regs.count[BRD_EQ_COUNT_LENGTH]++; }

/* Coefficients of an MMSE FIR */
int brd_eq_dpi_mmse(double pw50, double snr_db, double jitter_share, int *coef) {
  int i;

  for (i = 0; i < BRD_EQ_TAPS_MAX; i++) coef[i] = 0;
  if (!eq_ready) return -1;
  return brd_eq_mmse_coef(&eq_cfg, pw50, snr_db, jitter_share, coef);
}
