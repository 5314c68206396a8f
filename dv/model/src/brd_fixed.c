/* Fixed-point decoding steps, bit-exact to the decoding rules */
#include <string.h>

#include "brd_model.h"

#if defined(__SSE2__)
#include <emmintrin.h>
#endif

#if !defined(__GNUC__)
#error "the model uses the vector extensions of gcc and clang"
#endif

/*
 * Sixteen lanes of 16 bits, one per field element or deviation, held as two
 * halves of eight so that every operation maps onto one SSE2 instruction.
 * Wider vector types get split into scalar code without AVX.
 */
typedef int16_t half_t __attribute__((vector_size(16)));

typedef struct {
  half_t part[2];
} lanes_t;

static inline lanes_t load(const int16_t *from) {
  lanes_t value;
  memcpy(&value, from, sizeof(value));
  return value;
}

static inline void store(int16_t *to, lanes_t value) { memcpy(to, &value, sizeof(value)); }

static inline lanes_t splat(int value) {
  lanes_t result;
  half_t zero = {0};
  result.part[0] = zero + (int16_t)value;
  result.part[1] = result.part[0];
  return result;
}

static inline lanes_t choose(lanes_t mask, lanes_t when_set, lanes_t when_clear) {
  lanes_t result;
  int part;
  for (part = 0; part < 2; part++)
    result.part[part] =
        (when_set.part[part] & mask.part[part]) | (when_clear.part[part] & ~mask.part[part]);
  return result;
}

static inline lanes_t below(lanes_t a, lanes_t b) {
  lanes_t result;
  result.part[0] = (half_t)(a.part[0] < b.part[0]);
  result.part[1] = (half_t)(a.part[1] < b.part[1]);
  return result;
}

static inline half_t half_min(half_t a, half_t b) {
#if defined(__SSE2__)
  return (half_t)_mm_min_epi16((__m128i)a, (__m128i)b);
#else
  half_t mask = (half_t)(a < b);
  return (a & mask) | (b & ~mask);
#endif
}

static inline lanes_t smaller(lanes_t a, lanes_t b) {
  lanes_t result;
  result.part[0] = half_min(a.part[0], b.part[0]);
  result.part[1] = half_min(a.part[1], b.part[1]);
  return result;
}

static inline lanes_t minus(lanes_t a, lanes_t b) {
  lanes_t result;
  result.part[0] = a.part[0] - b.part[0];
  result.part[1] = a.part[1] - b.part[1];
  return result;
}

static inline int lowest(lanes_t value) {
  half_t both = half_min(value.part[0], value.part[1]);
#if defined(__clang__) || __GNUC__ >= 12
  both = half_min(both, __builtin_shufflevector(both, both, 4, 5, 6, 7, 0, 1, 2, 3));
  both = half_min(both, __builtin_shufflevector(both, both, 2, 3, 0, 1, 6, 7, 4, 5));
  both = half_min(both, __builtin_shufflevector(both, both, 1, 0, 3, 2, 5, 4, 7, 6));
  return both[0];
#else
  int minimum = both[0];
  int x;
  for (x = 1; x < 8; x++) minimum = both[x] < minimum ? both[x] : minimum;
  return minimum;
#endif
}

/* Unordered pairs {e1, e2} of nonzero, different deviations with e1 ^ e2 = eta */
static int pair_first[BRD_Q][7];
static int pair_second[BRD_Q][7];
static int16_t mul_lanes[BRD_Q][BRD_Q];
static int tables_ready;

static void make_tables(void) {
  int eta;
  int e1;
  int x;

  if (tables_ready) return;
  brd_gf_init();
  for (eta = 1; eta < BRD_Q; eta++) {
    int count = 0;
    for (e1 = 1; e1 < BRD_Q; e1++) {
      int e2 = e1 ^ eta;
      if (e2 > e1) {
        pair_first[eta][count] = e1;
        pair_second[eta][count] = e2;
        count++;
      }
    }
  }
  for (eta = 0; eta < BRD_Q; eta++)
    for (x = 0; x < BRD_Q; x++) mul_lanes[eta][x] = brd_gf_mul_table[eta][x];
  tables_ready = 1;
}

int brd_cfg_set(brd_cfg_t *cfg, int p, int n_m, int w_m) {
  if (n_m < BRD_N_M_MIN || n_m > BRD_N_M_MAX || w_m < BRD_W_M_MIN || w_m > BRD_W_M_MAX || p < 1)
    return -1;
  cfg->p = p;
  cfg->n_m = n_m;
  cfg->w_m = w_m;
  cfg->msg_max = (1 << w_m) - 1;
  cfg->app_max = (1 << (w_m + 2)) - 1;
  make_tables();
  return 0;
}

void brd_regs_default(brd_regs_t *regs) {
  regs->offset = 0;
  regs->limit = 20;
  regs->retry_enable = 0;
  regs->retry_offset = 1;
  regs->retry_limit = 20;
}

int brd_regs_check(const brd_regs_t *regs, const brd_cfg_t *cfg) {
  if (regs->offset < 0 || regs->offset > cfg->msg_max) return -1;
  if (regs->retry_offset < 0 || regs->retry_offset > cfg->msg_max) return -1;
  if (regs->limit < 1 || regs->limit > BRD_ITER_MAX) return -1;
  if (regs->retry_limit < 1 || regs->retry_limit > BRD_ITER_MAX) return -1;
  return 0;
}

static const brd_c2v_t zero_c2v = {0, {0}};

/* T = APP - Cvar, normalized and saturated to W_APP bits */
void brd_fx_extrinsic(const brd_cfg_t *cfg, const int16_t *app, const brd_c2v_t *c2v, int h,
                      int16_t *t) {
  const uint8_t *mul = brd_gf_mul_table[h];
  const brd_c2v_t *message = c2v ? c2v : &zero_c2v;
  const uint8_t *c = message->c;
  int zc = message->hd;
  int16_t gathered[BRD_Q];
  lanes_t difference;
  int x;

  for (x = 0; x < BRD_Q; x++) gathered[x] = c[mul[x] ^ zc];
  difference = minus(load(app), load(gathered));
  difference = minus(difference, splat(lowest(difference)));
  store(t, smaller(difference, splat(cfg->app_max)));
}

/*
 * Permute to the check domain and keep the n_m - 1 smallest deltas. Each
 * check-domain element y gets the unique key (V(y), y), so repeatedly taking
 * and removing the smallest key lists the elements in order of (delta, field
 * element). The first key is (0, zv), the message hard decision, and the next
 * n_m - 1 are the kept deviations, ties going to the lower element.
 */
void brd_fx_v2c(const brd_cfg_t *cfg, const int16_t *t, int h, int offset, brd_v2c_t *v2c) {
  int msg_max = cfg->msg_max;
  int size = cfg->n_m;
  lanes_t value = smaller(load(t), splat(msg_max));
  lanes_t order = load(mul_lanes[h]);
  lanes_t keys;
  half_t taken = {0};
  int16_t sorted[BRD_N_M_MAX];
  int16_t q[BRD_Q];
  int hd;
  int fill;
  int x;

  taken += (int16_t)0x7FFF;
  keys.part[0] = (value.part[0] << 4) | order.part[0];
  keys.part[1] = (value.part[1] << 4) | order.part[1];
  for (x = 0; x < size; x++) {
    int key = lowest(keys);
    half_t match = {0};
    match += (int16_t)key;
    sorted[x] = (int16_t)key;
    keys.part[0] |= (half_t)(keys.part[0] == match) & taken;
    keys.part[1] |= (half_t)(keys.part[1] == match) & taken;
  }

  hd = sorted[0] & 0xF;
  fill = (sorted[size - 1] >> 4) + offset;
  if (fill > msg_max) fill = msg_max;

  v2c->hd = hd;
  v2c->count = size;
  v2c->fill = fill;
  v2c->eta[0] = 0;
  v2c->value[0] = 0;
  store(q, splat(fill));
  q[0] = 0;
  for (x = 1; x < size; x++) {
    int eta = (sorted[x] & 0xF) ^ hd;
    v2c->eta[x] = eta;
    v2c->value[x] = sorted[x] >> 4;
    q[eta] = (int16_t)(sorted[x] >> 4);
  }
  memcpy(v2c->q, q, sizeof(q));
}

void brd_fx_cnu_clear(const brd_cfg_t *cfg, brd_row_state_t *state) {
  int eta;

  memset(state, 0, sizeof(*state));
  for (eta = 1; eta < BRD_Q; eta++) {
    state->min1[eta] = cfg->msg_max;
    state->min2[eta] = cfg->msg_max;
  }
}

void brd_fx_cnu_add(brd_row_state_t *state, int column, const brd_v2c_t *v2c) {
  lanes_t q = load(v2c->q);
  lanes_t min1 = load(state->min1);
  lanes_t min2 = load(state->min2);
  lanes_t idx1 = load(state->idx1);
  lanes_t idx2 = load(state->idx2);
  lanes_t here = splat(column);
  lanes_t below1 = below(q, min1);
  lanes_t below2 = below(q, min2);

  state->col_hd[column] = v2c->hd;
  state->beta ^= v2c->hd;
  store(state->min2, choose(below1, min1, choose(below2, q, min2)));
  store(state->idx2, choose(below1, idx1, choose(below2, here, idx2)));
  store(state->min1, choose(below1, q, min1));
  store(state->idx1, choose(below1, here, idx1));
}

/*
 * Trellis output from first and second choices. A missing second choice is
 * carried as a value above any sum, so a pair with neither ends at MSG_MAX
 * after the final saturation, as the rule asks.
 */
static void combine(const brd_cfg_t *cfg, const int *first, const int *from, const int *second,
                    uint8_t *c) {
  int eta;
  int k;

  c[0] = 0;
  for (eta = 1; eta < BRD_Q; eta++) {
    int best = first[eta];
    for (k = 0; k < 7; k++) {
      int e1 = pair_first[eta][k];
      int e2 = pair_second[eta][k];
      int term;
      if (from[e1] != from[e2]) {
        term = first[e1] + first[e2];
      } else {
        int left = second[e1] + first[e2];
        int right = first[e1] + second[e2];
        term = left < right ? left : right;
      }
      if (term < best) best = term;
    }
    c[eta] = (uint8_t)(best > cfg->msg_max ? cfg->msg_max : best);
  }
}

#define NO_SECOND 1024

void brd_fx_cnu_output(const brd_cfg_t *cfg, const brd_row_state_t *state, int column,
                       brd_c2v_t *c2v) {
  int first[BRD_Q];
  int from[BRD_Q];
  int second[BRD_Q];
  int eta;

  for (eta = 1; eta < BRD_Q; eta++) {
    if (state->idx1[eta] != column) {
      first[eta] = state->min1[eta];
      from[eta] = state->idx1[eta];
      second[eta] = state->idx2[eta] != column ? state->min2[eta] : NO_SECOND;
    } else {
      first[eta] = state->min2[eta];
      from[eta] = state->idx2[eta];
      second[eta] = NO_SECOND;
    }
  }
  combine(cfg, first, from, second, c2v->c);
  c2v->hd = (uint8_t)(state->beta ^ state->col_hd[column]);
}

/* First choice, its column and second choice of deviation e for one column */
static inline void choices(const brd_row_state_t *state, int column, int touched, int e, int *first,
                           int *from, int *second) {
  if (!((touched >> e) & 1)) {
    *first = state->min1[e];
    *from = state->idx1[e];
    *second = state->min2[e];
  } else if (state->idx1[e] != column) {
    *first = state->min1[e];
    *from = state->idx1[e];
    *second = NO_SECOND;
  } else {
    *first = state->min2[e];
    *from = state->idx2[e];
    *second = NO_SECOND;
  }
}

/* Pair term from the choices of its two deviations */
static inline int pair_term(const brd_row_state_t *state, int column, int touched, int e1, int e2) {
  int first1, from1, second1;
  int first2, from2, second2;
  int left;
  int right;

  choices(state, column, touched, e1, &first1, &from1, &second1);
  choices(state, column, touched, e2, &first2, &from2, &second2);
  if (from1 != from2) return first1 + first2;
  left = second1 + first2;
  right = first1 + second2;
  return left < right ? left : right;
}

#define KEPT_PAIRS 3

/*
 * Only the deviations whose min1 or min2 sits in column j (its touched set)
 * look different from column j, and for them the first and second choices
 * can only grow. So every pair term of column j is at least the term the pair
 * has for a column that holds no minimum at all (the common term). We keep the
 * three smallest common terms of each eta, found once per row. A column walks
 * them in order, recomputing the touched ones, and stops at the first
 * untouched pair, because nothing after it can be smaller. Only when all
 * three are touched is every pair recomputed. The spare lane 0 of the state
 * is never read here.
 */
void brd_fx_cnu_output_row(const brd_cfg_t *cfg, const brd_row_state_t *state, int nb_cols,
                           brd_c2v_t *c2v) {
  int msg_max = cfg->msg_max;
  int touched_by[BRD_MAX_COLS];
  int best_value[BRD_Q][KEPT_PAIRS];
  int best_e1[BRD_Q][KEPT_PAIRS];
  int best_e2[BRD_Q][KEPT_PAIRS];
  int walks_of[BRD_Q];
  uint8_t common[BRD_Q];
  int column;
  int eta;
  int k;

  memset(touched_by, 0, (size_t)nb_cols * sizeof(int));
  memset(walks_of, 0, sizeof(walks_of));
  for (eta = 1; eta < BRD_Q; eta++) {
    touched_by[state->idx1[eta]] |= 1 << eta;
    touched_by[state->idx2[eta]] |= 1 << eta;
  }

  /* Smallest common pair terms, the earlier pair first on ties */
  common[0] = 0;
  for (eta = 1; eta < BRD_Q; eta++) {
    int best;
    for (k = 0; k < KEPT_PAIRS; k++) {
      best_value[eta][k] = 1 << 30;
      best_e1[eta][k] = 0;
      best_e2[eta][k] = 0;
    }
    for (k = 0; k < 7; k++) {
      int e1 = pair_first[eta][k];
      int e2 = pair_second[eta][k];
      int term;
      int place;
      if (state->idx1[e1] != state->idx1[e2]) {
        term = state->min1[e1] + state->min1[e2];
      } else {
        int left = state->min2[e1] + state->min1[e2];
        int right = state->min1[e1] + state->min2[e2];
        term = left < right ? left : right;
      }
      if (term >= best_value[eta][KEPT_PAIRS - 1]) continue;
      for (place = KEPT_PAIRS - 1; place > 0 && best_value[eta][place - 1] > term; place--) {
        best_value[eta][place] = best_value[eta][place - 1];
        best_e1[eta][place] = best_e1[eta][place - 1];
        best_e2[eta][place] = best_e2[eta][place - 1];
      }
      best_value[eta][place] = term;
      best_e1[eta][place] = e1;
      best_e2[eta][place] = e2;
    }
    best = state->min1[eta] < best_value[eta][0] ? state->min1[eta] : best_value[eta][0];
    common[eta] = (uint8_t)(best > msg_max ? msg_max : best);
    walks_of[eta] |= 1 << eta;
    walks_of[best_e1[eta][0]] |= 1 << eta;
    walks_of[best_e2[eta][0]] |= 1 << eta;
  }

  for (column = 0; column < nb_cols; column++) {
    int touched = touched_by[column];
    int walks = 0;
    int rest;
    uint8_t *c = c2v[column].c;

    c2v[column].hd = (uint8_t)(state->beta ^ state->col_hd[column]);
    memcpy(c, common, BRD_Q);
    for (rest = touched; rest; rest &= rest - 1) walks |= walks_of[__builtin_ctz(rest)];

    for (; walks; walks &= walks - 1) {
      int best;
      int best_from;
      int best_second;
      int term;
      int pair;
      eta = __builtin_ctz(walks);
      choices(state, column, touched, eta, &best, &best_from, &best_second);

      for (k = 0; k < KEPT_PAIRS; k++) {
        int e1 = best_e1[eta][k];
        int e2 = best_e2[eta][k];
        if (!(((touched >> e1) | (touched >> e2)) & 1)) {
          if (best_value[eta][k] < best) best = best_value[eta][k];
          break;
        }
        term = pair_term(state, column, touched, e1, e2);
        if (term < best) best = term;
      }

      /* Every kept pair touched */
      if (k == KEPT_PAIRS) {
        for (pair = 0; pair < 7; pair++) {
          term = pair_term(state, column, touched, pair_first[eta][pair], pair_second[eta][pair]);
          if (term < best) best = term;
        }
      }
      c[eta] = (uint8_t)(best > msg_max ? msg_max : best);
    }
  }
}

void brd_fx_app_update(const brd_cfg_t *cfg, const int16_t *t, const brd_c2v_t *c2v, int h,
                       int16_t *app) {
  const uint8_t *mul = brd_gf_mul_table[h];
  const uint8_t *c = c2v->c;
  int zc = c2v->hd;
  int16_t gathered[BRD_Q];
  lanes_t sum;
  int x;

  for (x = 0; x < BRD_Q; x++) gathered[x] = c[mul[x] ^ zc];
  sum = load(t);
  sum.part[0] += load(gathered).part[0];
  sum.part[1] += load(gathered).part[1];
  sum = minus(sum, splat(lowest(sum)));
  store(app, smaller(sum, splat(cfg->app_max)));
}

int brd_fx_hd(const int16_t *app) {
  int x;
  for (x = 0; x < BRD_Q - 1 && app[x] != 0; x++) {
  }
  return x;
}
