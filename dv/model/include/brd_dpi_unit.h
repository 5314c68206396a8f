/* DPI-C entry points of the unit testbenches */
#ifndef BRD_DPI_UNIT_H
#define BRD_DPI_UNIT_H

#ifdef __cplusplus
extern "C" {
#endif

/* Numbered check-node rows, so a bench can hold several at once */
#define BRD_UNIT_ROWS 8

/* Configuration and stimulus */
int brd_unit_init(int n_m, int w_m);
void brd_unit_seed(int seed);
int brd_unit_random(int bound);
int brd_unit_gf_mul(int a, int b);
int brd_unit_edge_coef(int exp_a, int exp_b, int row);

/* Check node */
void brd_unit_row_clear(int row);
void brd_unit_row_add(int row, int column, int v2c_hd, const int *eta, const int *value, int fill);
void brd_unit_row_state(int row, int *beta, int *col_hd, int *min1, int *idx1, int *min2,
                        int *idx2);
void brd_unit_row_output(int row, int column, int *c2v_hd, int *c2v);

/* Variable node */
void brd_unit_vnu_issue(const int *app, int c2v_hd, const int *c2v, int h, int offset, int *t,
                        int *v2c_hd, int *eta, int *value, int *fill);
void brd_unit_vnu_retire(const int *t, int c2v_hd, const int *c2v, int h, int *app);
int brd_unit_hd(const int *app);

#ifdef __cplusplus
}
#endif

#endif
