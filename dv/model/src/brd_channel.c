/* Channel model, special sectors and input beats */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "brd_model.h"

/* Same rounding on every host, see brd_rng.c */
#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif
#if defined(__clang__)
#pragma STDC FP_CONTRACT OFF
#endif

#define SYMBOL_STRIDE 96

int brd_sector_alloc(brd_sector_t *sector, int n) {
  memset(sector, 0, sizeof(*sector));
  sector->n = n;
  sector->hd = (uint8_t *)calloc((size_t)n, 1);
  sector->rel = (uint8_t *)calloc((size_t)n * BRD_Q, 1);
  sector->llr = (double *)calloc((size_t)n * BRD_Q, sizeof(double));
  sector->word = (uint8_t *)calloc((size_t)n, 1);
  sector->beats = (n + 1) / 2;
  sector->qscale = 2.0;
  if (!sector->hd || !sector->rel || !sector->llr || !sector->word) {
    brd_sector_free(sector);
    return -1;
  }
  return 0;
}

void brd_sector_free(brd_sector_t *sector) {
  free(sector->hd);
  free(sector->rel);
  free(sector->llr);
  free(sector->word);
  memset(sector, 0, sizeof(*sector));
}

double brd_channel_sigma2(const brd_code_t *code, double ebn0_db) {
  double rate = (double)code->k / (double)code->n;
  double ebn0 = brd_exp(ebn0_db / 10.0 * 2.30258509299404568402);
  return 1.0 / (2.0 * rate * ebn0);
}

static int quantize(double value, double qscale) {
  double scaled = floor(value * qscale + 0.5);
  return scaled > (double)BRD_REL_MAX ? BRD_REL_MAX : (int)scaled;
}

void brd_sector_erase(brd_sector_t *sector, int n) {
  int eta;

  sector->hd[n] = 0;
  for (eta = 0; eta < BRD_Q; eta++) {
    sector->rel[n * BRD_Q + eta] = 0;
    sector->llr[n * BRD_Q + eta] = 0.0;
  }
}

void brd_sector_set_symbol(brd_sector_t *sector, int n, int hd, const int *rel) {
  int eta;

  sector->hd[n] = (uint8_t)(hd & 0xF);
  sector->rel[n * BRD_Q] = 0;
  sector->llr[n * BRD_Q] = 0.0;
  for (eta = 1; eta < BRD_Q; eta++) {
    int value = rel[eta - 1] & BRD_REL_MAX;
    sector->rel[n * BRD_Q + eta] = (uint8_t)value;
    sector->llr[n * BRD_Q + eta] = (double)value / sector->qscale;
  }
}

/* BPSK over AWGN, one bit a dimension */
static void transmit(brd_sector_t *sector, const brd_code_t *code, double sigma2, double qscale,
                     brd_rng_t *rng) {
  double sigma = sqrt(sigma2);
  int n;
  int bit;
  int eta;

  for (n = 0; n < code->n; n++) {
    double magnitude[4];
    int hd = 0;
    for (bit = 0; bit < 4; bit++) {
      double sent = ((sector->word[n] >> bit) & 1) ? -1.0 : 1.0;
      double received = sent + sigma * brd_rng_gauss(rng);
      double llr = 2.0 * received / sigma2;
      if (llr < 0.0) hd |= 1 << bit;
      magnitude[bit] = fabs(llr);
    }
    sector->hd[n] = (uint8_t)hd;
    sector->rel[n * BRD_Q] = 0;
    sector->llr[n * BRD_Q] = 0.0;
    for (eta = 1; eta < BRD_Q; eta++) {
      double sum = 0.0;
      for (bit = 0; bit < 4; bit++) {
        if ((eta >> bit) & 1) sum += magnitude[bit];
      }
      sector->llr[n * BRD_Q + eta] = sum;
      sector->rel[n * BRD_Q + eta] = (uint8_t)quantize(sum, qscale);
    }
  }
}

/*
 * Make the channel reliabilities of every symbol tie across the truncation
 * boundary: the four deviations at sorted places n_m - 3 to n_m take the value
 * of the first of them, so two are kept and two get the fill value.
 */
static void force_ties(brd_sector_t *sector, const brd_cfg_t *cfg) {
  int first = cfg->n_m - 3;
  int last = cfg->n_m;
  int n;

  for (n = 0; n < sector->n; n++) {
    uint8_t *rel = sector->rel + n * BRD_Q;
    int order[BRD_NUM_DEV];
    int count;
    int place;
    int value;

    for (count = 0; count < BRD_NUM_DEV; count++) {
      int eta = count + 1;
      place = count;
      while (place > 0 && rel[order[place - 1]] > rel[eta]) {
        order[place] = order[place - 1];
        place--;
      }
      order[place] = eta;
    }
    value = rel[order[first]];
    for (place = first; place <= last; place++) {
      rel[order[place]] = (uint8_t)value;
      sector->llr[n * BRD_Q + order[place]] = (double)value / sector->qscale;
    }
  }
}

void brd_sector_build(brd_sector_t *sector, const brd_code_t *code, const brd_cfg_t *cfg,
                      const brd_channel_t *channel, brd_rng_t *rng) {
  int n;
  int eta;

  sector->beats = (code->n + 1) / 2;
  sector->length_error = 0;
  sector->qscale = channel->qscale;
  sector->has_word = 0;

  switch (channel->kind) {
    case BRD_KIND_AWGN:
    case BRD_KIND_BURST:
    case BRD_KIND_TIE: {
      uint8_t *info = (uint8_t *)malloc((size_t)code->k);
      for (n = 0; n < code->k; n++) info[n] = (uint8_t)(brd_rng_next(rng) >> 60);
      brd_code_encode(code, info, sector->word);
      free(info);
      sector->has_word = 1;
      transmit(sector, code, brd_channel_sigma2(code, channel->ebn0_db), channel->qscale, rng);
      if (channel->kind == BRD_KIND_TIE) force_ties(sector, cfg);
      if (channel->kind == BRD_KIND_BURST) {
        for (n = channel->burst_start; n < channel->burst_start + channel->burst_length; n++) {
          if (n >= 0 && n < code->n) brd_sector_erase(sector, n);
        }
      }
      break;
    }

    case BRD_KIND_ZERO:
      memset(sector->word, 0, (size_t)code->n);
      sector->has_word = 1;
      for (n = 0; n < code->n; n++) {
        sector->hd[n] = 0;
        for (eta = 1; eta < BRD_Q; eta++) {
          sector->rel[n * BRD_Q + eta] = BRD_REL_MAX;
          sector->llr[n * BRD_Q + eta] = (double)BRD_REL_MAX / channel->qscale;
        }
      }
      break;

    case BRD_KIND_RANDOM:
      for (n = 0; n < code->n; n++) {
        sector->hd[n] = (uint8_t)(brd_rng_next(rng) >> 60);
        for (eta = 1; eta < BRD_Q; eta++) {
          int value = (int)(brd_rng_next(rng) >> 58);
          sector->rel[n * BRD_Q + eta] = (uint8_t)value;
          sector->llr[n * BRD_Q + eta] = (double)value / channel->qscale;
        }
      }
      break;

    default:
      for (n = 0; n < code->n; n++) brd_sector_erase(sector, n);
      break;
  }
}

/* Bit fields of a 192-bit beat, word 0 holds bits 31:0 */
static void put_field(uint32_t beat[6], int position, int width, int value) {
  int bit;
  for (bit = 0; bit < width; bit++) {
    int at = position + bit;
    if ((value >> bit) & 1)
      beat[at >> 5] |= 1u << (at & 31);
    else
      beat[at >> 5] &= ~(1u << (at & 31));
  }
}

static int get_field(const uint32_t beat[6], int position, int width) {
  int bit;
  int value = 0;
  for (bit = 0; bit < width; bit++) {
    int at = position + bit;
    value |= (int)((beat[at >> 5] >> (at & 31)) & 1u) << bit;
  }
  return value;
}

void brd_sector_pack_beat(const brd_sector_t *sector, int m, uint32_t beat[6]) {
  int half;
  int eta;

  memset(beat, 0, 6 * sizeof(uint32_t));
  for (half = 0; half < 2; half++) {
    int n = 2 * m + half;
    int base = half * SYMBOL_STRIDE;
    if (n >= sector->n) break;
    put_field(beat, base, 4, sector->hd[n]);
    for (eta = 1; eta < BRD_Q; eta++)
      put_field(beat, base + 4 + 6 * (eta - 1), 6, sector->rel[n * BRD_Q + eta]);
  }
}

void brd_sector_unpack_beat(brd_sector_t *sector, int m, const uint32_t beat[6]) {
  int half;
  int eta;

  for (half = 0; half < 2; half++) {
    int n = 2 * m + half;
    int base = half * SYMBOL_STRIDE;
    int rel[BRD_NUM_DEV];
    if (n >= sector->n) break;
    for (eta = 1; eta < BRD_Q; eta++) rel[eta - 1] = get_field(beat, base + 4 + 6 * (eta - 1), 6);
    brd_sector_set_symbol(sector, n, get_field(beat, base, 4), rel);
  }
}
