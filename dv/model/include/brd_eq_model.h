/* Reference model of the adaptive FIR equalizer with timing recovery */
#ifndef BRD_EQ_MODEL_H
#define BRD_EQ_MODEL_H

#include <stdint.h>

#include "brd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Fixed values of the specification */
#define BRD_EQ_PHASES 32
#define BRD_EQ_H_SHIFT 7
#define BRD_EQ_P_FRAC 20
#define BRD_EQ_I_FRAC 28
#define BRD_EQ_COEF_W 10
#define BRD_EQ_COEF_FRAC 8
#define BRD_EQ_LMS_FRAC 14
#define BRD_EQ_ACC_W (BRD_EQ_COEF_W + BRD_EQ_LMS_FRAC)
#define BRD_EQ_D_T 32
#define BRD_EQ_D_L 32
#define BRD_EQ_ANGLE_W 12
#define BRD_EQ_CORDIC_STEPS 10
#define BRD_EQ_GAIN_OFF 31
#define BRD_EQ_N_TAPS_MAX 14
#define BRD_EQ_SAMPLES_PER_BEAT 8
#define BRD_EQ_SM_LEN_MAX 32

/* Register byte offsets */
#define BRD_EQ_REG_ID 0x000
#define BRD_EQ_REG_CTRL 0x004
#define BRD_EQ_REG_STATUS 0x008
#define BRD_EQ_REG_FREQ_INIT 0x00C
#define BRD_EQ_REG_LOOP_GAIN 0x010
#define BRD_EQ_REG_TARGET 0x014
#define BRD_EQ_REG_ZPS 0x018
#define BRD_EQ_REG_MODE 0x01C
#define BRD_EQ_REG_SYNC_PATTERN 0x020
#define BRD_EQ_REG_SYNC_CTRL 0x024
#define BRD_EQ_REG_LMS 0x028
#define BRD_EQ_REG_READ_BEATS_MAX 0x02C
#define BRD_EQ_REG_READ_COUNT 0x030
#define BRD_EQ_REG_SYNC_MISS_COUNT 0x034
#define BRD_EQ_REG_SHORT_READ_COUNT 0x038
#define BRD_EQ_REG_LENGTH_ERROR_COUNT 0x03C
#define BRD_EQ_REG_FINAL_T 0x040
#define BRD_EQ_REG_ZPS_PHASE 0x044
#define BRD_EQ_REG_COEF 0x100
#define BRD_EQ_REG_COEF_LIVE 0x200
#define BRD_EQ_ID_VALUE 0x42444551u
#define BRD_EQ_FREQ_MIN 983040
#define BRD_EQ_FREQ_MAX 1114112

/* Beat modes, as in brd_eq_dpi.h */
enum { BRD_EQ_MODE_ZPS = 0, BRD_EQ_MODE_ACQ, BRD_EQ_MODE_SYNC, BRD_EQ_MODE_DATA, BRD_EQ_MODE_DRAIN };

/* Counters */
enum { BRD_EQ_COUNT_READ = 0, BRD_EQ_COUNT_SYNC_MISS, BRD_EQ_COUNT_SHORT, BRD_EQ_COUNT_LENGTH };

/* Parameters and the word lengths that follow from them */
typedef struct {
  int adc_w;
  int out_w;
  int n_taps;
  int interp_taps;
  int n_bits;
  int x_w;
  int fir_shift;
  int main_tap;
  int reach; /* S = INTERP_TAPS / 2 - 1 */
} brd_eq_cfg_t;

int brd_eq_cfg_set(brd_eq_cfg_t *cfg, int adc_w, int out_w, int n_taps, int interp_taps,
                   int n_bits);
void brd_eq_cfg_default(brd_eq_cfg_t *cfg);
int brd_eq_target0_reset(const brd_eq_cfg_t *cfg);
int brd_eq_coef_reset(const brd_eq_cfg_t *cfg, int tap);

/* Register values that steer one read, as sampled at its first beat */
typedef struct {
  int freq_init;
  int kp_acq;
  int ki_acq;
  int kp_trk;
  int ki_trk;
  int target[3];
  int zps_beats;
  int zps_gap_log2;
  int zps_start;
  int acq_beats;
  int sync_beats;
  uint32_t sync_pattern;
  int sm_len;
  int sync_thresh;
  int lms_en;
  int lms_mu;
  int read_beats_max;
} brd_eq_params_t;

/* Register file */
typedef struct {
  uint32_t freq_init;
  uint32_t loop_gain;
  uint32_t target;
  uint32_t zps;
  uint32_t mode;
  uint32_t sync_pattern;
  uint32_t sync_ctrl;
  uint32_t lms;
  uint32_t read_beats_max;
  uint32_t coef[BRD_EQ_N_TAPS_MAX];
  uint32_t count[4];
  uint32_t final_t;
  uint32_t zps_phase;
  int coef_live[BRD_EQ_N_TAPS_MAX];
  int load_pending;
  int read_open;
} brd_eq_regs_t;

void brd_eq_regs_reset(const brd_eq_cfg_t *cfg, brd_eq_regs_t *regs);
int brd_eq_regs_write(const brd_eq_cfg_t *cfg, brd_eq_regs_t *regs, int addr, uint32_t data,
                      int strb);
int brd_eq_regs_read(const brd_eq_cfg_t *cfg, const brd_eq_regs_t *regs, int addr,
                     uint32_t *data);
void brd_eq_regs_params(const brd_eq_regs_t *regs, brd_eq_params_t *params);
void brd_eq_params_default(const brd_eq_cfg_t *cfg, brd_eq_params_t *params);

/* Coefficients carried from read to read */
#define BRD_EQ_UPDATE_QUEUE 64

typedef struct {
  int64_t beat;
  double gradient[BRD_EQ_N_TAPS_MAX];
  int mu;
} brd_eq_update_t;

typedef struct {
  double acc[BRD_EQ_N_TAPS_MAX];
  int64_t next_beat; /* g of the next formed beat */
  int queued;
  brd_eq_update_t queue[BRD_EQ_UPDATE_QUEUE];
  int load_carried;
  int carried[BRD_EQ_N_TAPS_MAX];
} brd_eq_live_t;

void brd_eq_live_reset(const brd_eq_cfg_t *cfg, brd_eq_live_t *live);

/* One read through the equalizer */
enum { BRD_EQ_FIXED = 0, BRD_EQ_FLOAT = 1 };

typedef struct {
  int adc_beats;
  int length_error;
  int formed;      /* M */
  int found;
  int mark_beat;   /* m_f */
  int k_end;
  int last_data;   /* m_d */
  int data;        /* n */
  int short_read;
  int out_beats;
  int64_t first_global;
  double *out;     /* out_beats * 8 samples */
  double *x;       /* 8M interpolated samples */
  double *y;       /* 8M equalized samples */
  uint8_t *decision; /* b(k) for k_end < k, 8M entries */
  double *position;  /* P(m) in units of 2^-P_FRAC */
  double *period;    /* T(m) in units of 2^-P_FRAC */
  double *timing_error;
  uint8_t *mode;
  int *last_sample;
  double coef_used[BRD_EQ_N_TAPS_MAX]; /* coefficients of beat m_d */
  double final_t;
  double zps_phase;
  double zps_delta;
  int capacity;
} brd_eq_read_t;

void brd_eq_read_init(brd_eq_read_t *read);
void brd_eq_read_free(brd_eq_read_t *read);
int brd_eq_run(const brd_eq_cfg_t *cfg, const brd_eq_params_t *params, brd_eq_live_t *live,
               int arith, const int16_t *adc, int adc_beats, int length_error, int load,
               const int *load_coef, brd_eq_read_t *read);

/* Building blocks, exposed for the self-tests */
int brd_eq_cordic(int64_t i_sum, int64_t q_sum);
int brd_eq_fdts(const double *y, int a1, int a2, const int *target);
double brd_eq_interp_weight(int taps, double mu, int t);
int brd_eq_interp_table_entry(int taps, int phase, int t);
void brd_eq_mark_weights(uint32_t pattern, int sm_len, int *weights);

/* Channel */
typedef struct {
  int adc_w;
  double t;             /* ADC samples a bit */
  double pw50;          /* in bit periods */
  double snr_db;
  double jitter_share;  /* part of the noise power that is jitter */
  double gain;          /* ADC LSB for a read-back level of one */
  int gate;             /* preamble bit where the read gate opens, -1 random */
  int preamble_bits;
  uint32_t mark_pattern;
  int mark_len;
  int mark;             /* 0 writes preamble in place of the mark */
  int data_bits;
  int tail_bits;
  int truncate_beats;   /* 0 keeps the whole read */
  const uint8_t *data;  /* data bits to write, NULL for random ones */
  int step_sample;      /* ADC sample of a timing step, 0 for none */
  double step_phase;    /* jump of the sampling time there, in bit periods */
  double step_t;        /* period ratio from there on, 0 keeps t */
  int noise_only;       /* 1 draws the ADC noise but leaves the samples at zero */
} brd_eq_channel_t;

typedef struct {
  int written;        /* bits written */
  int data_start;     /* index of data bit 0 in the written bits */
  uint8_t *bits;      /* written bits */
  int adc_beats;
  int16_t *adc;       /* 8 * adc_beats samples */
  double phase;       /* time of ADC sample 0 in bit periods */
} brd_eq_channel_read_t;

void brd_eq_channel_default(brd_eq_channel_t *channel, const brd_eq_cfg_t *cfg, double t,
                            double snr_db);
double brd_eq_noise_power(const brd_eq_channel_t *channel);
double brd_eq_white_sigma(const brd_eq_channel_t *channel);
double brd_eq_jitter_sigma(const brd_eq_channel_t *channel);
int brd_eq_channel_run(const brd_eq_channel_t *channel, brd_rng_t *rng,
                       brd_eq_channel_read_t *out);
void brd_eq_channel_free(brd_eq_channel_read_t *out);
double brd_eq_channel_time(const brd_eq_channel_t *channel, double start, double sample);

/* Ideal front end, known timing and a float MMSE FIR */
void brd_eq_ideal_samples(const brd_eq_channel_t *channel, const uint8_t *bits, int n,
                          brd_rng_t *rng, double *samples);
int brd_eq_mmse_train(const brd_eq_cfg_t *cfg, const brd_eq_channel_t *channel,
                      const int *target, brd_rng_t *rng, int train_bits, double *coef);
void brd_eq_ideal_output(const brd_eq_cfg_t *cfg, const double *coef, const double *samples,
                         int n, double *y);
int brd_eq_mmse_coef(const brd_eq_cfg_t *cfg, double pw50, double snr_db, double jitter_share,
                     int *coef);
double brd_eq_ideal_value(const int *target, const uint8_t *bits, int k);

#ifdef __cplusplus
}
#endif

#endif
