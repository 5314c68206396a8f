/* DPI-C layer of the unit testbenches, built on the fixed-point steps */
#include "brd_dpi_unit.h"

#include <stdio.h>
#include <string.h>

#include "brd_model.h"

static brd_cfg_t unit_cfg;
static int unit_ready;
static brd_rng_t unit_rng;
static brd_row_state_t unit_rows[BRD_UNIT_ROWS];

static int valid_row(int row) {
  if (!unit_ready || row < 0 || row >= BRD_UNIT_ROWS) {
    fprintf(stderr, "brd_unit: row %d is not available\n", row);
    return 0;
  }
  return 1;
}

/* Configuration and stimulus */
int brd_unit_init(int n_m, int w_m) {
  int row;

  unit_ready = 0;
  if (brd_cfg_set(&unit_cfg, 1, n_m, w_m) != 0) {
    fprintf(stderr, "brd_unit: illegal n_m %d or w_m %d\n", n_m, w_m);
    return -1;
  }
  for (row = 0; row < BRD_UNIT_ROWS; row++) brd_fx_cnu_clear(&unit_cfg, &unit_rows[row]);
  brd_rng_seed(&unit_rng, 1, 0);
  unit_ready = 1;
  return 0;
}

/* Stream 7 keeps the bench stimulus apart from the sector streams */
void brd_unit_seed(int seed) { brd_rng_seed(&unit_rng, (uint64_t)(uint32_t)seed, 7); }

int brd_unit_random(int bound) {
  if (bound <= 1) return 0;
  return (int)((brd_rng_next(&unit_rng) >> 32) % (uint64_t)bound);
}

int brd_unit_gf_mul(int a, int b) {
  brd_gf_init();
  return brd_gf_mul_table[a & 0xF][b & 0xF];
}

int brd_unit_edge_coef(int exp_a, int exp_b, int row) {
  brd_gf_init();
  if (exp_a < 0 || exp_b < 0 || row < 0) return -1;
  return brd_gf_exp_table[(exp_a + exp_b * (row % 15)) % 15];
}

/* Check node */
void brd_unit_row_clear(int row) {
  if (!valid_row(row)) return;
  brd_fx_cnu_clear(&unit_cfg, &unit_rows[row]);
}

/* The list is (0, 0) and n_m - 1 entries, every other deviation takes the fill */
void brd_unit_row_add(int row, int column, int v2c_hd, const int *eta, const int *value,
                      int fill) {
  brd_v2c_t v2c;
  int entry;
  int x;

  if (!valid_row(row)) return;
  if (column < 0 || column >= BRD_MAX_COLS) {
    fprintf(stderr, "brd_unit: column %d out of range\n", column);
    return;
  }
  memset(&v2c, 0, sizeof(v2c));
  v2c.hd = v2c_hd & 0xF;
  v2c.count = unit_cfg.n_m;
  v2c.fill = fill & unit_cfg.msg_max;
  for (x = 1; x < BRD_Q; x++) v2c.q[x] = (int16_t)v2c.fill;
  for (entry = 1; entry < unit_cfg.n_m; entry++) {
    int deviation = eta[entry] & 0xF;
    v2c.eta[entry] = deviation;
    v2c.value[entry] = value[entry] & unit_cfg.msg_max;
    if (deviation != 0) v2c.q[deviation] = (int16_t)v2c.value[entry];
  }
  brd_fx_cnu_add(&unit_rows[row], column, &v2c);
}

void brd_unit_row_state(int row, int *beta, int *col_hd, int *min1, int *idx1, int *min2,
                        int *idx2) {
  const brd_row_state_t *state;
  int x;

  if (!valid_row(row)) return;
  state = &unit_rows[row];
  *beta = state->beta;
  for (x = 0; x < BRD_MAX_COLS; x++) col_hd[x] = state->col_hd[x];
  for (x = 0; x < BRD_Q; x++) {
    min1[x] = x == 0 ? 0 : state->min1[x];
    idx1[x] = x == 0 ? 0 : state->idx1[x];
    min2[x] = x == 0 ? 0 : state->min2[x];
    idx2[x] = x == 0 ? 0 : state->idx2[x];
  }
}

void brd_unit_row_output(int row, int column, int *c2v_hd, int *c2v) {
  brd_c2v_t message;
  int x;

  if (!valid_row(row)) return;
  if (column < 0 || column >= BRD_MAX_COLS) {
    fprintf(stderr, "brd_unit: column %d out of range\n", column);
    return;
  }
  brd_fx_cnu_output(&unit_cfg, &unit_rows[row], column, &message);
  *c2v_hd = message.hd;
  for (x = 0; x < BRD_Q; x++) c2v[x] = message.c[x];
}

/* Variable node */
void brd_unit_vnu_issue(const int *app, int c2v_hd, const int *c2v, int h, int offset, int *t,
                        int *v2c_hd, int *eta, int *value, int *fill) {
  int16_t app_word[BRD_Q];
  int16_t extrinsic[BRD_Q];
  brd_c2v_t old;
  brd_v2c_t v2c;
  int x;

  if (!unit_ready) return;
  for (x = 0; x < BRD_Q; x++) {
    app_word[x] = (int16_t)(app[x] & unit_cfg.app_max);
    old.c[x] = (uint8_t)(x == 0 ? 0 : c2v[x] & unit_cfg.msg_max);
  }
  old.hd = (uint8_t)(c2v_hd & 0xF);
  brd_fx_extrinsic(&unit_cfg, app_word, &old, h & 0xF, extrinsic);
  brd_fx_v2c(&unit_cfg, extrinsic, h & 0xF, offset & unit_cfg.msg_max, &v2c);
  for (x = 0; x < BRD_Q; x++) {
    t[x] = extrinsic[x];
    eta[x] = x < v2c.count ? v2c.eta[x] : 0;
    value[x] = x < v2c.count ? v2c.value[x] : 0;
  }
  *v2c_hd = v2c.hd;
  *fill = v2c.fill;
}

void brd_unit_vnu_retire(const int *t, int c2v_hd, const int *c2v, int h, int *app) {
  int16_t extrinsic[BRD_Q];
  int16_t app_word[BRD_Q];
  brd_c2v_t message;
  int x;

  if (!unit_ready) return;
  for (x = 0; x < BRD_Q; x++) {
    extrinsic[x] = (int16_t)(t[x] & unit_cfg.app_max);
    message.c[x] = (uint8_t)(x == 0 ? 0 : c2v[x] & unit_cfg.msg_max);
  }
  message.hd = (uint8_t)(c2v_hd & 0xF);
  brd_fx_app_update(&unit_cfg, extrinsic, &message, h & 0xF, app_word);
  for (x = 0; x < BRD_Q; x++) app[x] = app_word[x];
}

int brd_unit_hd(const int *app) {
  int16_t app_word[BRD_Q];
  int x;

  for (x = 0; x < BRD_Q; x++) app_word[x] = (int16_t)app[x];
  return brd_fx_hd(app_word);
}
