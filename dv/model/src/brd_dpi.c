/* DPI-C layer: one code, one configuration and numbered sector slots */
#include "brd_dpi.h"

#include <stdio.h>
#include <string.h>

#include "brd_model.h"

typedef struct {
  int built;
  int decoded;
  brd_sector_t sector;
  brd_result_t result;
} slot_t;

static brd_code_t model_code;
static brd_cfg_t model_cfg;
static brd_decoder_t *model_decoder;
static slot_t model_slots[BRD_SLOTS];
static int model_ready;
static brd_row_state_t unit_state;

static void release(void) {
  int slot;

  for (slot = 0; slot < BRD_SLOTS; slot++) {
    if (model_slots[slot].built) {
      brd_sector_free(&model_slots[slot].sector);
      brd_result_free(&model_slots[slot].result);
    }
    memset(&model_slots[slot], 0, sizeof(slot_t));
  }
  brd_decoder_free(model_decoder);
  model_decoder = NULL;
  if (model_ready) brd_code_free(&model_code);
  model_ready = 0;
}

static slot_t *get_slot(int slot, int need_decoded) {
  if (!model_ready || slot < 0 || slot >= BRD_SLOTS || !model_slots[slot].built) {
    fprintf(stderr, "brd_model: slot %d is not built\n", slot);
    return NULL;
  }
  if (need_decoded && !model_slots[slot].decoded) {
    fprintf(stderr, "brd_model: slot %d is not decoded\n", slot);
    return NULL;
  }
  return &model_slots[slot];
}

static int valid_symbol(int n) { return model_ready && n >= 0 && n < model_code.n; }

/* Configuration */
int brd_model_init(const char *code_path, int z, int p, int nb_cols, int n_m, int w_m) {
  char error[256];

  release();
  if (brd_cfg_set(&model_cfg, p, n_m, w_m) != 0) {
    fprintf(stderr, "brd_model: illegal n_m %d or w_m %d\n", n_m, w_m);
    return -1;
  }
  if (brd_code_load(&model_code, code_path, error, sizeof(error)) != 0) {
    fprintf(stderr, "brd_model: %s\n", error);
    return -1;
  }
  model_ready = 1;
  if (model_code.z != z || model_code.nb_cols != nb_cols || p < 1 || z % p != 0) {
    fprintf(stderr, "brd_model: %s holds Z %d NB_COLS %d, asked for Z %d NB_COLS %d P %d\n",
            code_path, model_code.z, model_code.nb_cols, z, nb_cols, p);
    release();
    return -1;
  }
  if (brd_code_prepare_encoder(&model_code) != 0) {
    fprintf(stderr, "brd_model: parity part of %s is singular\n", code_path);
    release();
    return -1;
  }
  model_decoder = brd_decoder_new(&model_code, &model_cfg);
  if (!model_decoder) {
    release();
    return -1;
  }
  return 0;
}

int brd_model_beats_in(void) { return model_ready ? (model_code.n + 1) / 2 : 0; }

int brd_model_beats_out(void) { return model_ready ? brd_result_beats(&model_code) : 0; }

int brd_model_edge_coef(int layer, int column, int row) {
  if (!model_ready || layer < 0 || layer >= BRD_NB_ROWS || column < 0 ||
      column >= model_code.nb_cols || row < 0 || row >= model_code.z)
    return -1;
  return brd_code_coef(&model_code, layer, column, row);
}

int brd_model_gf_mul(int a, int b) {
  brd_gf_init();
  return brd_gf_mul_table[a & 0xF][b & 0xF];
}

int brd_model_gf_inv(int a) {
  brd_gf_init();
  return brd_gf_inv_table[a & 0xF];
}

/* Sector construction */
int brd_model_build(int slot, int kind, int seed, double ebn0_db, double qscale, int burst_start,
                    int burst_length) {
  slot_t *entry;
  brd_channel_t channel;
  brd_rng_t rng;

  if (!model_ready || slot < 0 || slot >= BRD_SLOTS || kind < BRD_SECTOR_AWGN ||
      kind > BRD_SECTOR_RANDOM || !(qscale > 0.0))
    return -1;
  entry = &model_slots[slot];
  if (!entry->built) {
    if (brd_sector_alloc(&entry->sector, model_code.n) != 0) return -1;
    if (brd_result_alloc(&entry->result, model_code.n) != 0) {
      brd_sector_free(&entry->sector);
      return -1;
    }
    entry->built = 1;
  }
  entry->decoded = 0;

  channel.kind = kind;
  channel.ebn0_db = ebn0_db;
  channel.qscale = qscale;
  channel.burst_start = burst_start;
  channel.burst_length = burst_length;
  brd_rng_seed(&rng, (uint64_t)(uint32_t)seed, 0);
  brd_sector_build(&entry->sector, &model_code, &model_cfg, &channel, &rng);
  return 0;
}

void brd_model_set_symbol(int slot, int n, int hd, const int *rel) {
  slot_t *entry = get_slot(slot, 0);
  if (!entry || !valid_symbol(n)) return;
  brd_sector_set_symbol(&entry->sector, n, hd, rel);
  entry->decoded = 0;
}

void brd_model_get_symbol(int slot, int n, int *hd, int *rel) {
  slot_t *entry = get_slot(slot, 0);
  int eta;
  if (!entry || !valid_symbol(n)) return;
  *hd = entry->sector.hd[n];
  for (eta = 1; eta < BRD_Q; eta++) rel[eta - 1] = entry->sector.rel[n * BRD_Q + eta];
}

void brd_model_input_beat(int slot, int m, svBitVecVal *beat) {
  slot_t *entry = get_slot(slot, 0);
  uint32_t words[6];
  int word;
  if (!entry || m < 0 || m >= brd_model_beats_in()) return;
  brd_sector_pack_beat(&entry->sector, m, words);
  for (word = 0; word < 6; word++) beat[word] = words[word];
}

void brd_model_set_input_beat(int slot, int m, const svBitVecVal *beat) {
  slot_t *entry = get_slot(slot, 0);
  uint32_t words[6];
  int word;
  if (!entry || m < 0 || m >= brd_model_beats_in()) return;
  for (word = 0; word < 6; word++) words[word] = beat[word];
  brd_sector_unpack_beat(&entry->sector, m, words);
  entry->decoded = 0;
}

void brd_model_set_framing(int slot, int beats, int length_error) {
  slot_t *entry = get_slot(slot, 0);
  if (!entry) return;
  if (beats < 0) beats = 0;
  if (beats > brd_model_beats_in()) beats = brd_model_beats_in();
  entry->sector.beats = beats;
  entry->sector.length_error = length_error ? 1 : 0;
  entry->decoded = 0;
}

/* Decoding and expected output */
int brd_model_decode(int slot, int offset, int limit, int retry_enable, int retry_offset,
                     int retry_limit, int tag) {
  slot_t *entry = get_slot(slot, 0);
  brd_regs_t regs;

  if (!entry) return -1;
  regs.offset = offset;
  regs.limit = limit;
  regs.retry_enable = retry_enable ? 1 : 0;
  regs.retry_offset = retry_offset;
  regs.retry_limit = retry_limit;
  if (brd_decode_fixed(model_decoder, &entry->sector, &regs, tag, &entry->result) != 0) {
    fprintf(stderr, "brd_model: decode of slot %d refused, illegal register value\n", slot);
    entry->decoded = 0;
    return -1;
  }
  entry->decoded = 1;
  return brd_result_beats(&model_code);
}

unsigned long long brd_model_output_beat(int slot, int m) {
  slot_t *entry = get_slot(slot, 1);
  if (!entry) return 0;
  return (unsigned long long)brd_result_beat(&model_code, &entry->result, m);
}

void brd_model_result(int slot, int *iterations, int *converged, int *unsatisfied, int *changed,
                      int *retry, int *length_error) {
  slot_t *entry = get_slot(slot, 1);
  if (!entry) return;
  *iterations = entry->result.iterations;
  *converged = entry->result.converged;
  *unsatisfied = entry->result.unsatisfied;
  *changed = entry->result.changed;
  *retry = entry->result.retry;
  *length_error = entry->result.length_error;
}

int brd_model_hd(int slot, int n) {
  slot_t *entry = get_slot(slot, 1);
  if (!entry || !valid_symbol(n)) return -1;
  return entry->result.hd[n];
}

int brd_model_app(int slot, int n, int x) {
  slot_t *entry = get_slot(slot, 1);
  if (!entry || !valid_symbol(n) || x < 0 || x >= BRD_Q) return -1;
  return entry->result.app[n * BRD_Q + x];
}

int brd_model_trace_unsatisfied(int slot, int iteration) {
  slot_t *entry = get_slot(slot, 1);
  if (!entry || iteration < 0 || iteration > entry->result.iterations) return -1;
  return entry->result.trace[iteration];
}

/* Unit-level functions */
void brd_model_vnu_issue(const int *app, int c2v_hd, const int *c2v, int h, int offset, int *t,
                         int *v2c_hd, int *eta, int *value, int *fill) {
  int16_t app_word[BRD_Q];
  int16_t extrinsic[BRD_Q];
  brd_c2v_t old;
  brd_v2c_t v2c;
  int x;

  if (!model_ready) return;
  for (x = 0; x < BRD_Q; x++) {
    app_word[x] = (int16_t)(app[x] & model_cfg.app_max);
    old.c[x] = (uint8_t)(x == 0 ? 0 : c2v[x] & model_cfg.msg_max);
  }
  old.hd = (uint8_t)(c2v_hd & 0xF);
  brd_fx_extrinsic(&model_cfg, app_word, &old, h & 0xF, extrinsic);
  brd_fx_v2c(&model_cfg, extrinsic, h & 0xF, offset, &v2c);
  for (x = 0; x < BRD_Q; x++) {
    t[x] = extrinsic[x];
    eta[x] = x < v2c.count ? v2c.eta[x] : 0;
    value[x] = x < v2c.count ? v2c.value[x] : 0;
  }
  *v2c_hd = v2c.hd;
  *fill = v2c.fill;
}

void brd_model_vnu_retire(const int *t, int c2v_hd, const int *c2v, int h, int *app) {
  int16_t extrinsic[BRD_Q];
  int16_t app_word[BRD_Q];
  brd_c2v_t message;
  int x;

  if (!model_ready) return;
  for (x = 0; x < BRD_Q; x++) {
    extrinsic[x] = (int16_t)(t[x] & model_cfg.app_max);
    message.c[x] = (uint8_t)(x == 0 ? 0 : c2v[x] & model_cfg.msg_max);
  }
  message.hd = (uint8_t)(c2v_hd & 0xF);
  brd_fx_app_update(&model_cfg, extrinsic, &message, h & 0xF, app_word);
  for (x = 0; x < BRD_Q; x++) app[x] = app_word[x];
}

void brd_model_cnu_clear(void) {
  if (!model_ready) return;
  brd_fx_cnu_clear(&model_cfg, &unit_state);
}

/* The list is (0, 0) and n_m - 1 entries, every other deviation takes the fill */
void brd_model_cnu_add(int column, int v2c_hd, const int *eta, const int *value, int fill) {
  brd_v2c_t v2c;
  int entry;
  int x;

  if (!model_ready || column < 0 || column >= BRD_MAX_COLS) return;
  memset(&v2c, 0, sizeof(v2c));
  v2c.hd = v2c_hd & 0xF;
  v2c.count = model_cfg.n_m;
  v2c.fill = fill & model_cfg.msg_max;
  for (x = 1; x < BRD_Q; x++) v2c.q[x] = v2c.fill;
  for (entry = 1; entry < model_cfg.n_m; entry++) {
    int deviation = eta[entry] & 0xF;
    v2c.eta[entry] = deviation;
    v2c.value[entry] = value[entry] & model_cfg.msg_max;
    if (deviation != 0) v2c.q[deviation] = v2c.value[entry];
  }
  brd_fx_cnu_add(&unit_state, column, &v2c);
}

void brd_model_cnu_output(int column, int *c2v_hd, int *c2v) {
  brd_c2v_t message;
  int x;

  if (!model_ready || column < 0 || column >= BRD_MAX_COLS) return;
  brd_fx_cnu_output(&model_cfg, &unit_state, column, &message);
  *c2v_hd = message.hd;
  for (x = 0; x < BRD_Q; x++) c2v[x] = message.c[x];
}

void brd_model_cnu_state(int eta, int *min1, int *idx1, int *min2, int *idx2) {
  if (!model_ready || eta < 1 || eta >= BRD_Q) return;
  *min1 = unit_state.min1[eta];
  *idx1 = unit_state.idx1[eta];
  *min2 = unit_state.min2[eta];
  *idx2 = unit_state.idx2[eta];
}

int brd_model_cnu_beta(void) { return unit_state.beta; }
