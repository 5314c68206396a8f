/* Reference model of the GF(16) layered EMS decoder */
#ifndef BRD_MODEL_H
#define BRD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BRD_Q 16
#define BRD_NUM_DEV 15
#define BRD_NB_ROWS 3
#define BRD_REL_MAX 63
#define BRD_ITER_MAX 31
#define BRD_N_M_MIN 4
#define BRD_N_M_MAX 10
#define BRD_W_M_MIN 5
#define BRD_W_M_MAX 7

/* Field */
extern uint8_t brd_gf_mul_table[BRD_Q][BRD_Q];
extern uint8_t brd_gf_inv_table[BRD_Q];
extern uint8_t brd_gf_exp_table[15];
extern uint8_t brd_gf_log_table[BRD_Q];
void brd_gf_init(void);
int brd_gf_mul_slow(int a, int b);

/* Code and encoder */
typedef struct {
  int z;
  int nb_cols;
  int n;
  int k;
  int m;
  uint16_t *shift; /* [3][nb_cols] */
  uint8_t *exp_a;  /* [3][nb_cols] */
  uint8_t *exp_b;  /* [3][nb_cols] */
  uint8_t *coef;   /* [3][z][nb_cols], h(i, j, r) */
  int32_t *var;    /* [3][z][nb_cols], symbol of row r, column j */
  uint8_t *lu;     /* [3z][3z] factored parity part, or NULL */
  int32_t *perm;   /* [3z] row order of the factorization */
} brd_code_t;

int brd_code_load(brd_code_t *code, const char *path, char *error, int error_size);
void brd_code_free(brd_code_t *code);
int brd_code_coef(const brd_code_t *code, int layer, int column, int row);
int brd_code_syndrome(const brd_code_t *code, const uint8_t *word, uint8_t *syndrome);
int brd_code_prepare_encoder(brd_code_t *code);
void brd_code_encode(const brd_code_t *code, const uint8_t *info, uint8_t *word);

/* Decoder configuration */
typedef struct {
  int n_m;
  int w_m;
  int p;
  int msg_max;
  int app_max;
} brd_cfg_t;

int brd_cfg_set(brd_cfg_t *cfg, int p, int n_m, int w_m);

/* Register values in force for one sector */
typedef struct {
  int offset;
  int limit;
  int retry_enable;
  int retry_offset;
  int retry_limit;
} brd_regs_t;

void brd_regs_default(brd_regs_t *regs);
int brd_regs_check(const brd_regs_t *regs, const brd_cfg_t *cfg);

/* Random numbers */
typedef struct {
  uint64_t s[4];
  int has_spare;
  double spare;
} brd_rng_t;

void brd_rng_seed(brd_rng_t *rng, uint64_t seed, uint64_t stream);
uint64_t brd_rng_next(brd_rng_t *rng);
double brd_rng_uniform(brd_rng_t *rng);
double brd_rng_gauss(brd_rng_t *rng);
double brd_log(double x);
double brd_exp(double x);

/* Sector as delivered to the decoder */
typedef struct {
  int n;
  uint8_t *hd;   /* [n] channel hard decisions */
  uint8_t *rel;  /* [n][16] 6-bit reliabilities by deviation, rel[0] = 0 */
  double *llr;   /* [n][16] reliabilities before quantization */
  uint8_t *word; /* [n] transmitted codeword */
  int has_word;
  double qscale; /* llr = rel / qscale for symbols set by value */
  int beats;     /* beats delivered, symbols from 2 * beats on are erasures */
  int length_error;
} brd_sector_t;

enum brd_kind {
  BRD_KIND_AWGN = 0,
  BRD_KIND_ZERO = 1,
  BRD_KIND_BURST = 2,
  BRD_KIND_TIE = 3,
  BRD_KIND_CUSTOM = 4,
  BRD_KIND_RANDOM = 5
};

typedef struct {
  int kind;
  double ebn0_db;
  double qscale;
  int burst_start;
  int burst_length;
} brd_channel_t;

int brd_sector_alloc(brd_sector_t *sector, int n);
void brd_sector_free(brd_sector_t *sector);
void brd_sector_build(brd_sector_t *sector, const brd_code_t *code, const brd_cfg_t *cfg,
                      const brd_channel_t *channel, brd_rng_t *rng);
void brd_sector_erase(brd_sector_t *sector, int n);
void brd_sector_set_symbol(brd_sector_t *sector, int n, int hd, const int *rel);
void brd_sector_pack_beat(const brd_sector_t *sector, int m, uint32_t beat[6]);
void brd_sector_unpack_beat(brd_sector_t *sector, int m, const uint32_t beat[6]);
double brd_channel_sigma2(const brd_code_t *code, double ebn0_db);

/* Decoding result */
typedef struct {
  int decoded;
  int iterations;
  int converged;
  int unsatisfied;
  int changed;
  int retry;
  int length_error;
  int tag;
  int channel_unsatisfied;
  int trace[BRD_ITER_MAX + 1]; /* unsatisfied checks after each iteration */
  uint8_t *hd;                 /* [n] final hard decisions */
  int16_t *app;                /* [n][16] final APP, fixed-point mode only */
} brd_result_t;

int brd_result_alloc(brd_result_t *result, int n);
void brd_result_free(brd_result_t *result);
int brd_result_beats(const brd_code_t *code);
uint64_t brd_result_beat(const brd_code_t *code, const brd_result_t *result, int m);
uint64_t brd_result_status(const brd_result_t *result);

/* Check-node row state */
#define BRD_MAX_COLS 64

/* Entry 0 of each array is a spare lane and means nothing */
typedef struct {
  int beta;
  int col_hd[BRD_MAX_COLS];
  int16_t min1[BRD_Q];
  int16_t idx1[BRD_Q];
  int16_t min2[BRD_Q];
  int16_t idx2[BRD_Q];
} brd_row_state_t;

typedef struct {
  int beta;
  int col_hd[BRD_MAX_COLS];
  double min1[BRD_Q];
  int idx1[BRD_Q];
  double min2[BRD_Q];
  int idx2[BRD_Q];
} brd_row_state_float_t;

/* V2C message as seen by the check node */
typedef struct {
  int hd;
  int count;
  int eta[BRD_N_M_MAX];
  int value[BRD_N_M_MAX];
  int fill;
  int16_t q[BRD_Q];
} brd_v2c_t;

/* C2V message, c[0] is always 0 */
typedef struct {
  uint8_t hd;
  uint8_t c[BRD_Q];
} brd_c2v_t;

typedef struct {
  int hd;
  double q[BRD_Q];
} brd_v2c_float_t;

typedef struct {
  int hd;
  double c[BRD_Q];
} brd_c2v_float_t;

/* Fixed-point steps, a NULL C2V stands for the zero message */
void brd_fx_extrinsic(const brd_cfg_t *cfg, const int16_t *app, const brd_c2v_t *c2v, int h,
                      int16_t *t);
void brd_fx_v2c(const brd_cfg_t *cfg, const int16_t *t, int h, int offset, brd_v2c_t *v2c);
void brd_fx_cnu_clear(const brd_cfg_t *cfg, brd_row_state_t *state);
void brd_fx_cnu_add(brd_row_state_t *state, int column, const brd_v2c_t *v2c);
void brd_fx_cnu_output(const brd_cfg_t *cfg, const brd_row_state_t *state, int column,
                       brd_c2v_t *c2v);
void brd_fx_cnu_output_row(const brd_cfg_t *cfg, const brd_row_state_t *state, int nb_cols,
                           brd_c2v_t *c2v);
void brd_fx_app_update(const brd_cfg_t *cfg, const int16_t *t, const brd_c2v_t *c2v, int h,
                       int16_t *app);
int brd_fx_hd(const int16_t *app);

/* Floating-point steps */
void brd_fl_extrinsic(const double *app, const brd_c2v_float_t *c2v, int h, double *t);
void brd_fl_v2c(const double *t, int h, brd_v2c_float_t *v2c);
void brd_fl_cnu_clear(brd_row_state_float_t *state);
void brd_fl_cnu_add(brd_row_state_float_t *state, int column, const brd_v2c_float_t *v2c);
void brd_fl_cnu_output(const brd_row_state_float_t *state, int column, brd_c2v_float_t *c2v);
void brd_fl_app_update(const double *t, const brd_c2v_float_t *c2v, int h, double *app);
int brd_fl_hd(const double *app);

/* Decoders */
typedef struct brd_decoder brd_decoder_t;

brd_decoder_t *brd_decoder_new(const brd_code_t *code, const brd_cfg_t *cfg);
void brd_decoder_free(brd_decoder_t *decoder);
int brd_decode_fixed(brd_decoder_t *decoder, const brd_sector_t *sector, const brd_regs_t *regs,
                     int tag, brd_result_t *result);
int brd_decode_float(brd_decoder_t *decoder, const brd_sector_t *sector, const brd_regs_t *regs,
                     int tag, brd_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
