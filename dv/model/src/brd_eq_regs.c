/* Equalizer configuration and register file */
#include <string.h>

#include "brd_eq_model.h"

/* Configuration */
int brd_eq_cfg_set(brd_eq_cfg_t *cfg, int adc_w, int out_w, int n_taps, int interp_taps,
                   int n_bits) {
  if (adc_w < 6 || adc_w > 8 || out_w < 6 || out_w > 8 || n_taps < 6 ||
      n_taps > BRD_EQ_N_TAPS_MAX || (interp_taps != 4 && interp_taps != 6 && interp_taps != 8) ||
      n_bits < 8 || n_bits % 8 != 0 || n_bits / 8 + 1024 > 65535)
    return -1;
  cfg->adc_w = adc_w;
  cfg->out_w = out_w;
  cfg->n_taps = n_taps;
  cfg->interp_taps = interp_taps;
  cfg->n_bits = n_bits;
  cfg->x_w = adc_w + 3;
  cfg->fir_shift = BRD_EQ_COEF_FRAC + 2 + adc_w - out_w;
  cfg->main_tap = (n_taps - 1) / 2;
  cfg->reach = interp_taps / 2 - 1;
  return 0;
}

void brd_eq_cfg_default(brd_eq_cfg_t *cfg) { brd_eq_cfg_set(cfg, 7, 8, 10, 6, 36480); }

int brd_eq_target0_reset(const brd_eq_cfg_t *cfg) { return 5 << (cfg->out_w - 6); }

/* Reset FIR set, the 14-tap MMSE set of PW50/T = 2 centred on MAIN_TAP */
static const int coef_reset_table[14] = {-4, -6, -1, 2, -112, 71, 364, 72, -112, 3, -2, -7, 0, -5};

int brd_eq_coef_reset(const brd_eq_cfg_t *cfg, int tap) { return coef_reset_table[tap + 6 - cfg->main_tap]; }

/* Reset values */
void brd_eq_regs_reset(const brd_eq_cfg_t *cfg, brd_eq_regs_t *regs) {
  uint32_t target0 = (uint32_t)brd_eq_target0_reset(cfg);
  int i;

  memset(regs, 0, sizeof(*regs));
  regs->freq_init = 0x100000u;
  regs->loop_gain = 0x0B070A08u;
  regs->target = target0 | (2u * target0) << 8 | target0 << 16;
  regs->zps = 0x00000610u;
  regs->mode = 0x00400048u;
  regs->sync_pattern = 0xD3638F33u;
  regs->sync_ctrl = 32u | (55u * target0) << 16;
  regs->lms = 0x00000800u;
  regs->read_beats_max = (uint32_t)(cfg->n_bits / 8 + 1024);
  for (i = 0; i < cfg->n_taps; i++) {
    int value = brd_eq_coef_reset(cfg, i);
    regs->coef[i] = (uint32_t)value & ((1u << BRD_EQ_COEF_W) - 1u);
    regs->coef_live[i] = value;
  }
  for (i = 0; i < 4; i++) regs->count[i] = 0;
  regs->final_t = 0x100000u;
}

static uint32_t field(uint32_t word, int low, int width) {
  return (word >> low) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u));
}

static int sign_extend(uint32_t value, int width) {
  int result = (int)(value & ((1u << width) - 1u));

  return result >= (1 << (width - 1)) ? result - (1 << width) : result;
}

/* Legal values of each writable register */
static int legal(int addr, uint32_t word) {
  uint32_t beats;
  uint32_t gap;

  switch (addr) {
    case BRD_EQ_REG_CTRL:
      return (word & ~3u) == 0;
    case BRD_EQ_REG_FREQ_INIT:
      return word >= BRD_EQ_FREQ_MIN && word <= BRD_EQ_FREQ_MAX;
    case BRD_EQ_REG_LOOP_GAIN:
      return (word & 0xE0E0E0E0u) == 0;
    case BRD_EQ_REG_TARGET:
      return (word & 0xFF000000u) == 0;
    case BRD_EQ_REG_ZPS:
      beats = field(word, 0, 5);
      gap = field(word, 8, 3);
      return (word & 0xFF00F8E0u) == 0 && beats >= 1 && beats <= 16 && gap >= 2 && gap <= 7 &&
             beats <= (1u << gap);
    case BRD_EQ_REG_MODE:
      return (word & 0xFC00FC00u) == 0 && field(word, 16, 10) >= 1;
    case BRD_EQ_REG_SYNC_PATTERN:
      return 1;
    case BRD_EQ_REG_SYNC_CTRL:
      return (word & 0xC000FFC0u) == 0 && field(word, 0, 6) >= 3 && field(word, 0, 6) <= 32 &&
             field(word, 16, 14) >= 1;
    case BRD_EQ_REG_LMS:
      return (word & 0xFFFFF0FEu) == 0;
    case BRD_EQ_REG_READ_BEATS_MAX:
      return word >= 1 && word <= 65535;
    default:
      return (word >> BRD_EQ_COEF_W) == 0;
  }
}

/* Writable register at addr, or NULL */
static uint32_t *writable(const brd_eq_cfg_t *cfg, brd_eq_regs_t *regs, int addr) {
  switch (addr) {
    case BRD_EQ_REG_FREQ_INIT:
      return &regs->freq_init;
    case BRD_EQ_REG_LOOP_GAIN:
      return &regs->loop_gain;
    case BRD_EQ_REG_TARGET:
      return &regs->target;
    case BRD_EQ_REG_ZPS:
      return &regs->zps;
    case BRD_EQ_REG_MODE:
      return &regs->mode;
    case BRD_EQ_REG_SYNC_PATTERN:
      return &regs->sync_pattern;
    case BRD_EQ_REG_SYNC_CTRL:
      return &regs->sync_ctrl;
    case BRD_EQ_REG_LMS:
      return &regs->lms;
    case BRD_EQ_REG_READ_BEATS_MAX:
      return &regs->read_beats_max;
    default:
      break;
  }
  if (addr >= BRD_EQ_REG_COEF && addr < BRD_EQ_REG_COEF + 4 * cfg->n_taps && addr % 4 == 0)
    return &regs->coef[(addr - BRD_EQ_REG_COEF) / 4];
  return NULL;
}

/* PSLVERR as the return value */
int brd_eq_regs_write(const brd_eq_cfg_t *cfg, brd_eq_regs_t *regs, int addr, uint32_t data,
                      int strb) {
  uint32_t mask = 0;
  uint32_t *target;
  uint32_t word;
  int byte;
  int i;

  addr &= 0xFFF;
  for (byte = 0; byte < 4; byte++)
    if (strb & (1 << byte)) mask |= 0xFFu << (8 * byte);

  if (addr == BRD_EQ_REG_CTRL) {
    word = data & mask;
    if (!legal(addr, word)) return 1;
    if (word & 1u) regs->load_pending = 1;
    if (word & 2u)
      for (i = 0; i < 4; i++) regs->count[i] = 0;
    return 0;
  }

  target = writable(cfg, regs, addr);
  if (!target) return 1;
  word = (*target & ~mask) | (data & mask);
  if (!legal(addr, word)) return 1;
  *target = word;
  return 0;
}

int brd_eq_regs_read(const brd_eq_cfg_t *cfg, const brd_eq_regs_t *regs, int addr,
                     uint32_t *data) {
  *data = 0;
  addr &= 0xFFF;
  switch (addr) {
    case BRD_EQ_REG_ID:
      *data = BRD_EQ_ID_VALUE;
      return 0;
    case BRD_EQ_REG_CTRL:
      return 0;
    case BRD_EQ_REG_STATUS:
      *data = (uint32_t)(regs->load_pending ? 1 : 0) | (uint32_t)(regs->read_open ? 2 : 0);
      return 0;
    case BRD_EQ_REG_READ_COUNT:
    case BRD_EQ_REG_SYNC_MISS_COUNT:
    case BRD_EQ_REG_SHORT_READ_COUNT:
    case BRD_EQ_REG_LENGTH_ERROR_COUNT:
      *data = regs->count[(addr - BRD_EQ_REG_READ_COUNT) / 4];
      return 0;
    case BRD_EQ_REG_FINAL_T:
      *data = regs->final_t;
      return 0;
    case BRD_EQ_REG_ZPS_PHASE:
      *data = regs->zps_phase;
      return 0;
    default:
      break;
  }
  if (addr >= BRD_EQ_REG_COEF_LIVE && addr < BRD_EQ_REG_COEF_LIVE + 4 * cfg->n_taps &&
      addr % 4 == 0) {
    *data = (uint32_t)regs->coef_live[(addr - BRD_EQ_REG_COEF_LIVE) / 4];
    return 0;
  }
  {
    uint32_t *source = writable(cfg, (brd_eq_regs_t *)regs, addr);

    if (!source) return 1;
    *data = *source;
  }
  return 0;
}

/* Fields of the registers that steer a read */
void brd_eq_regs_params(const brd_eq_regs_t *regs, brd_eq_params_t *params) {
  params->freq_init = (int)field(regs->freq_init, 0, 21);
  params->kp_acq = (int)field(regs->loop_gain, 0, 5);
  params->ki_acq = (int)field(regs->loop_gain, 8, 5);
  params->kp_trk = (int)field(regs->loop_gain, 16, 5);
  params->ki_trk = (int)field(regs->loop_gain, 24, 5);
  params->target[0] = sign_extend(field(regs->target, 0, 8), 8);
  params->target[1] = sign_extend(field(regs->target, 8, 8), 8);
  params->target[2] = sign_extend(field(regs->target, 16, 8), 8);
  params->zps_beats = (int)field(regs->zps, 0, 5);
  params->zps_gap_log2 = (int)field(regs->zps, 8, 3);
  params->zps_start = (int)field(regs->zps, 16, 8);
  params->acq_beats = (int)field(regs->mode, 0, 10);
  params->sync_beats = (int)field(regs->mode, 16, 10);
  params->sync_pattern = regs->sync_pattern;
  params->sm_len = (int)field(regs->sync_ctrl, 0, 6);
  params->sync_thresh = (int)field(regs->sync_ctrl, 16, 14);
  params->lms_en = (int)field(regs->lms, 0, 1);
  params->lms_mu = (int)field(regs->lms, 8, 4);
  params->read_beats_max = (int)field(regs->read_beats_max, 0, 16);
}

void brd_eq_params_default(const brd_eq_cfg_t *cfg, brd_eq_params_t *params) {
  brd_eq_regs_t regs;

  brd_eq_regs_reset(cfg, &regs);
  brd_eq_regs_params(&regs, params);
}
