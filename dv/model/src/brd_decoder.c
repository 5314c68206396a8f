/* Layered schedule, stop rule, retry and output of both decoder modes */
#include <stdlib.h>
#include <string.h>

#include "brd_model.h"

struct brd_decoder {
  const brd_code_t *code;
  brd_cfg_t cfg;
  uint8_t *channel_hd;        /* [n] after framing */
  uint8_t *channel_rel;       /* [n][16] after framing and entry saturation */
  double *channel_llr;        /* [n][16] after framing */
  uint8_t *hd;                /* [n] */
  int16_t *app;               /* [n][16] */
  brd_c2v_t *c2v;             /* [3][z][nb_cols] */
  double *app_float;          /* [n][16] */
  brd_c2v_float_t *c2v_float; /* [3][z][nb_cols] */
};

brd_decoder_t *brd_decoder_new(const brd_code_t *code, const brd_cfg_t *cfg) {
  brd_decoder_t *decoder = (brd_decoder_t *)calloc(1, sizeof(brd_decoder_t));
  size_t edges = (size_t)code->m * (size_t)code->nb_cols;

  if (!decoder) return NULL;
  decoder->code = code;
  decoder->cfg = *cfg;
  decoder->channel_hd = (uint8_t *)malloc((size_t)code->n);
  decoder->channel_rel = (uint8_t *)malloc((size_t)code->n * BRD_Q);
  decoder->channel_llr = (double *)malloc((size_t)code->n * BRD_Q * sizeof(double));
  decoder->hd = (uint8_t *)malloc((size_t)code->n);
  decoder->app = (int16_t *)malloc((size_t)code->n * BRD_Q * sizeof(int16_t));
  decoder->c2v = (brd_c2v_t *)malloc(edges * sizeof(brd_c2v_t));
  if (!decoder->channel_hd || !decoder->channel_rel || !decoder->channel_llr || !decoder->hd ||
      !decoder->app || !decoder->c2v) {
    brd_decoder_free(decoder);
    return NULL;
  }
  return decoder;
}

void brd_decoder_free(brd_decoder_t *decoder) {
  if (!decoder) return;
  free(decoder->channel_hd);
  free(decoder->channel_rel);
  free(decoder->channel_llr);
  free(decoder->hd);
  free(decoder->app);
  free(decoder->c2v);
  free(decoder->app_float);
  free(decoder->c2v_float);
  free(decoder);
}

int brd_result_alloc(brd_result_t *result, int n) {
  memset(result, 0, sizeof(*result));
  result->hd = (uint8_t *)calloc((size_t)n, 1);
  result->app = (int16_t *)calloc((size_t)n * BRD_Q, sizeof(int16_t));
  if (!result->hd || !result->app) {
    brd_result_free(result);
    return -1;
  }
  return 0;
}

void brd_result_free(brd_result_t *result) {
  free(result->hd);
  free(result->app);
  memset(result, 0, sizeof(*result));
}

/* Symbols never delivered are erasures */
static void take_channel(brd_decoder_t *decoder, const brd_sector_t *sector) {
  const brd_code_t *code = decoder->code;
  int delivered = 2 * sector->beats;
  int n;
  int eta;

  for (n = 0; n < code->n; n++) {
    uint8_t *rel = decoder->channel_rel + n * BRD_Q;
    double *llr = decoder->channel_llr + n * BRD_Q;
    if (n >= delivered) {
      decoder->channel_hd[n] = 0;
      memset(rel, 0, BRD_Q);
      for (eta = 0; eta < BRD_Q; eta++) llr[eta] = 0.0;
      continue;
    }
    decoder->channel_hd[n] = sector->hd[n] & 0xF;
    rel[0] = 0;
    llr[0] = 0.0;
    for (eta = 1; eta < BRD_Q; eta++) {
      int value = sector->rel[n * BRD_Q + eta];
      rel[eta] = (uint8_t)(value > decoder->cfg.msg_max ? decoder->cfg.msg_max : value);
      llr[eta] = sector->llr[n * BRD_Q + eta];
    }
  }
}

/* One attempt in fixed point, returns 1 when it converged */
static int attempt_fixed(brd_decoder_t *decoder, int offset, int limit, brd_result_t *result) {
  const brd_code_t *code = decoder->code;
  const brd_cfg_t *cfg = &decoder->cfg;
  int nb_cols = code->nb_cols;
  int16_t t[BRD_MAX_COLS][BRD_Q];
  brd_row_state_t state;
  brd_v2c_t v2c;
  int iteration;
  int layer;
  int row;
  int j;
  int n;

  for (iteration = 1; iteration <= limit; iteration++) {
    int unsatisfied;

    for (layer = 0; layer < BRD_NB_ROWS; layer++) {
      for (row = 0; row < code->z; row++) {
        size_t edge = ((size_t)layer * (size_t)code->z + (size_t)row) * (size_t)nb_cols;
        const int32_t *var = code->var + edge;
        const uint8_t *coef = code->coef + edge;
        brd_c2v_t *c2v = decoder->c2v + edge;

        /* Issue side */
        brd_fx_cnu_clear(cfg, &state);
        for (j = 0; j < nb_cols; j++) {
          int v = var[j];
          int16_t channel_app[BRD_Q];
          const int16_t *app = decoder->app + (size_t)v * BRD_Q;
          if (iteration == 1 && layer == 0) {
            int x;
            for (x = 0; x < BRD_Q; x++)
              channel_app[x] = decoder->channel_rel[v * BRD_Q + (x ^ decoder->channel_hd[v])];
            app = channel_app;
          }
          brd_fx_extrinsic(cfg, app, iteration == 1 ? NULL : &c2v[j], coef[j], t[j]);
          brd_fx_v2c(cfg, t[j], coef[j], offset, &v2c);
          brd_fx_cnu_add(&state, j, &v2c);
        }

        /* Retire side */
        brd_fx_cnu_output_row(cfg, &state, nb_cols, c2v);
        for (j = 0; j < nb_cols; j++)
          brd_fx_app_update(cfg, t[j], &c2v[j], coef[j], decoder->app + (size_t)var[j] * BRD_Q);
      }
    }

    /* Iteration boundary */
    for (n = 0; n < code->n; n++) decoder->hd[n] = (uint8_t)brd_fx_hd(decoder->app + n * BRD_Q);
    unsatisfied = brd_code_syndrome(code, decoder->hd, NULL);
    result->trace[iteration] = unsatisfied;
    result->iterations = iteration;
    result->unsatisfied = unsatisfied;
    if (unsatisfied == 0) return 1;
  }
  return 0;
}

static int attempt_float(brd_decoder_t *decoder, int limit, brd_result_t *result) {
  const brd_code_t *code = decoder->code;
  int nb_cols = code->nb_cols;
  double t[BRD_MAX_COLS][BRD_Q];
  brd_row_state_float_t state;
  brd_v2c_float_t v2c;
  int iteration;
  int layer;
  int row;
  int j;
  int n;

  for (iteration = 1; iteration <= limit; iteration++) {
    int unsatisfied;

    for (layer = 0; layer < BRD_NB_ROWS; layer++) {
      for (row = 0; row < code->z; row++) {
        size_t edge = ((size_t)layer * (size_t)code->z + (size_t)row) * (size_t)nb_cols;
        const int32_t *var = code->var + edge;
        const uint8_t *coef = code->coef + edge;
        brd_c2v_float_t *c2v = decoder->c2v_float + edge;

        brd_fl_cnu_clear(&state);
        for (j = 0; j < nb_cols; j++) {
          int v = var[j];
          double channel_app[BRD_Q];
          const double *app = decoder->app_float + (size_t)v * BRD_Q;
          if (iteration == 1 && layer == 0) {
            int x;
            for (x = 0; x < BRD_Q; x++)
              channel_app[x] = decoder->channel_llr[v * BRD_Q + (x ^ decoder->channel_hd[v])];
            app = channel_app;
          }
          brd_fl_extrinsic(app, iteration == 1 ? NULL : &c2v[j], coef[j], t[j]);
          brd_fl_v2c(t[j], coef[j], &v2c);
          brd_fl_cnu_add(&state, j, &v2c);
        }

        for (j = 0; j < nb_cols; j++) {
          brd_fl_cnu_output(&state, j, &c2v[j]);
          brd_fl_app_update(t[j], &c2v[j], coef[j], decoder->app_float + (size_t)var[j] * BRD_Q);
        }
      }
    }

    for (n = 0; n < code->n; n++)
      decoder->hd[n] = (uint8_t)brd_fl_hd(decoder->app_float + n * BRD_Q);
    unsatisfied = brd_code_syndrome(code, decoder->hd, NULL);
    result->trace[iteration] = unsatisfied;
    result->iterations = iteration;
    result->unsatisfied = unsatisfied;
    if (unsatisfied == 0) return 1;
  }
  return 0;
}

static int decode(brd_decoder_t *decoder, const brd_sector_t *sector, const brd_regs_t *regs,
                  int tag, brd_result_t *result, int floating) {
  const brd_code_t *code = decoder->code;
  int converged;
  int n;

  if (brd_regs_check(regs, &decoder->cfg) != 0 || sector->n != code->n) return -1;
  if (floating && !decoder->app_float) {
    size_t edges = (size_t)code->m * (size_t)code->nb_cols;
    decoder->app_float = (double *)malloc((size_t)code->n * BRD_Q * sizeof(double));
    decoder->c2v_float = (brd_c2v_float_t *)malloc(edges * sizeof(brd_c2v_float_t));
    if (!decoder->app_float || !decoder->c2v_float) return -1;
  }

  take_channel(decoder, sector);
  memset(result->trace, 0, sizeof(result->trace));
  result->tag = tag & 0xFFFF;
  result->length_error = sector->length_error ? 1 : 0;
  result->retry = 0;
  result->channel_unsatisfied = brd_code_syndrome(code, decoder->channel_hd, NULL);
  result->trace[0] = result->channel_unsatisfied;

  if (result->channel_unsatisfied == 0) {
    /* Channel word is a codeword, the sector is not decoded */
    result->decoded = 0;
    result->iterations = 0;
    result->converged = 1;
    result->unsatisfied = 0;
    memcpy(decoder->hd, decoder->channel_hd, (size_t)code->n);
    for (n = 0; n < code->n; n++) {
      int x;
      for (x = 0; x < BRD_Q; x++)
        decoder->app[n * BRD_Q + x] =
            decoder->channel_rel[n * BRD_Q + (x ^ decoder->channel_hd[n])];
    }
  } else {
    result->decoded = 1;
    if (floating)
      converged = attempt_float(decoder, regs->limit, result);
    else
      converged = attempt_fixed(decoder, regs->offset, regs->limit, result);
    if (!converged && regs->retry_enable) {
      memset(result->trace + 1, 0, sizeof(result->trace) - sizeof(result->trace[0]));
      result->retry = 1;
      if (floating)
        converged = attempt_float(decoder, regs->retry_limit, result);
      else
        converged = attempt_fixed(decoder, regs->retry_offset, regs->retry_limit, result);
    }
    result->converged = converged;
  }

  /* Output and changed count */
  memcpy(result->hd, decoder->hd, (size_t)code->n);
  if (!floating) memcpy(result->app, decoder->app, (size_t)code->n * BRD_Q * sizeof(int16_t));
  result->changed = 0;
  for (n = 0; n < code->k; n++) result->changed += decoder->hd[n] != decoder->channel_hd[n];
  return 0;
}

int brd_decode_fixed(brd_decoder_t *decoder, const brd_sector_t *sector, const brd_regs_t *regs,
                     int tag, brd_result_t *result) {
  return decode(decoder, sector, regs, tag, result, 0);
}

int brd_decode_float(brd_decoder_t *decoder, const brd_sector_t *sector, const brd_regs_t *regs,
                     int tag, brd_result_t *result) {
  return decode(decoder, sector, regs, tag, result, 1);
}

int brd_result_beats(const brd_code_t *code) { return (code->k + 15) / 16 + 1; }

/* Data beats first, then the status beat */
uint64_t brd_result_beat(const brd_code_t *code, const brd_result_t *result, int m) {
  uint64_t beat = 0;
  int data_beats = (code->k + 15) / 16;
  int k;

  if (m == data_beats) return brd_result_status(result);
  if (m < 0 || m > data_beats) return 0;
  for (k = 0; k < 16; k++) {
    int n = 16 * m + k;
    if (n < code->k) beat |= (uint64_t)(result->hd[n] & 0xF) << (4 * k);
  }
  return beat;
}

uint64_t brd_result_status(const brd_result_t *result) {
  uint64_t status = 0;

  status |= (uint64_t)(result->tag & 0xFFFF);
  status |= (uint64_t)(result->iterations & 0x1F) << 16;
  status |= (uint64_t)(result->converged & 1) << 21;
  status |= (uint64_t)(result->retry & 1) << 22;
  status |= (uint64_t)(result->length_error & 1) << 23;
  status |= (uint64_t)(result->unsatisfied & 0xFFF) << 24;
  status |= (uint64_t)(result->changed & 0xFFFF) << 36;
  return status;
}
