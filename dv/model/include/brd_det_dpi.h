/* DPI-C entry points of the detector model */
#ifndef BRD_DET_DPI_H
#define BRD_DET_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

#define BRD_DET_SLOTS 16
#define BRD_DET_PARAM_SETS 8

/* Sector kinds for brd_det_dpi_channel */
enum { BRD_DET_RANDOM = 0, BRD_DET_GIVEN = 1, BRD_DET_ASPERITY = 2 };

/* Configuration and parameter sets */
int brd_det_dpi_config(int sample_w, int w, int a, int e, int n_bits, int bm_shift, int bm_max,
                       int pm_w);
void brd_det_dpi_param_word(int set, int offset, int word);
int brd_det_dpi_param_read(int set, int offset);
int brd_det_dpi_train(int set, int seed, int snr_centi_db, int alike);

/* Training on the samples and bits 0 to n_bits - 1 of slots first_slot onwards */
int brd_det_dpi_train_slots(int set, int first_slot, int slots, int n_bits);

/* Sector buffers */
int brd_det_dpi_channel(int slot, int seed, int snr_centi_db, int n_bits, int kind);
void brd_det_dpi_set_bit(int slot, int k, int bit);
void brd_det_dpi_set_sample(int slot, int k, int value);
int brd_det_dpi_sample(int slot, int k);
int brd_det_dpi_bit(int slot, int k);

/* Detection and expected output */
int brd_det_dpi_detect(int slot, int set, int n_samples);
void brd_det_dpi_beat(int slot, int b, int *words);
void brd_det_dpi_symbol(int slot, int m, int *hd, int *rel);

/* Alpha and beta of symbol m at boundary 4m + 4, modulo 2^PM_W, 16 states each */
void brd_det_dpi_metrics(int slot, int m, int *alpha, int *beta);

#ifdef __cplusplus
}
#endif

#endif
