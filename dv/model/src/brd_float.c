/* Floating-point decoding steps: full lists, no saturation */
#include <math.h>
#include <string.h>

#include "brd_model.h"

void brd_fl_extrinsic(const double *app, const brd_c2v_float_t *c2v, int h, double *t) {
  const uint8_t *mul = brd_gf_mul_table[h];
  double minimum;
  int x;

  for (x = 0; x < BRD_Q; x++) t[x] = app[x] - (c2v ? c2v->c[mul[x] ^ c2v->hd] : 0.0);
  minimum = t[0];
  for (x = 1; x < BRD_Q; x++)
    if (t[x] < minimum) minimum = t[x];
  for (x = 0; x < BRD_Q; x++) t[x] -= minimum;
}

void brd_fl_v2c(const double *t, int h, brd_v2c_float_t *v2c) {
  const uint8_t *mul = brd_gf_mul_table[h];
  double check[BRD_Q];
  int hd;
  int x;

  for (x = 0; x < BRD_Q; x++) check[mul[x]] = t[x];
  for (hd = 0; hd < BRD_Q - 1 && check[hd] != 0.0; hd++) {
  }
  v2c->hd = hd;
  for (x = 0; x < BRD_Q; x++) v2c->q[x] = check[hd ^ x];
}

void brd_fl_cnu_clear(brd_row_state_float_t *state) {
  int eta;

  memset(state, 0, sizeof(*state));
  for (eta = 0; eta < BRD_Q; eta++) {
    state->min1[eta] = INFINITY;
    state->min2[eta] = INFINITY;
  }
}

void brd_fl_cnu_add(brd_row_state_float_t *state, int column, const brd_v2c_float_t *v2c) {
  int eta;

  state->col_hd[column] = v2c->hd;
  state->beta ^= v2c->hd;
  for (eta = 1; eta < BRD_Q; eta++) {
    double q = v2c->q[eta];
    if (q < state->min1[eta]) {
      state->min2[eta] = state->min1[eta];
      state->idx2[eta] = state->idx1[eta];
      state->min1[eta] = q;
      state->idx1[eta] = column;
    } else if (q < state->min2[eta]) {
      state->min2[eta] = q;
      state->idx2[eta] = column;
    }
  }
}

void brd_fl_cnu_output(const brd_row_state_float_t *state, int column, brd_c2v_float_t *c2v) {
  double first[BRD_Q];
  double second[BRD_Q];
  int from[BRD_Q];
  int eta;
  int e1;

  for (eta = 1; eta < BRD_Q; eta++) {
    if (state->idx1[eta] != column) {
      first[eta] = state->min1[eta];
      from[eta] = state->idx1[eta];
      second[eta] = state->idx2[eta] != column ? state->min2[eta] : INFINITY;
    } else {
      first[eta] = state->min2[eta];
      from[eta] = state->idx2[eta];
      second[eta] = INFINITY;
    }
  }

  c2v->c[0] = 0.0;
  for (eta = 1; eta < BRD_Q; eta++) {
    double best = first[eta];
    for (e1 = 1; e1 < BRD_Q; e1++) {
      int e2 = e1 ^ eta;
      double term;
      if (e2 <= e1) continue;
      if (from[e1] != from[e2]) {
        term = first[e1] + first[e2];
      } else {
        double left = second[e1] + first[e2];
        double right = first[e1] + second[e2];
        term = left < right ? left : right;
      }
      if (term < best) best = term;
    }
    c2v->c[eta] = best;
  }
  c2v->hd = state->beta ^ state->col_hd[column];
}

void brd_fl_app_update(const double *t, const brd_c2v_float_t *c2v, int h, double *app) {
  const uint8_t *mul = brd_gf_mul_table[h];
  double minimum;
  int x;

  for (x = 0; x < BRD_Q; x++) app[x] = t[x] + c2v->c[mul[x] ^ c2v->hd];
  minimum = app[0];
  for (x = 1; x < BRD_Q; x++)
    if (app[x] < minimum) minimum = app[x];
  for (x = 0; x < BRD_Q; x++) app[x] -= minimum;
}

int brd_fl_hd(const double *app) {
  int x;
  for (x = 0; x < BRD_Q - 1 && app[x] != 0.0; x++) {
  }
  return x;
}
