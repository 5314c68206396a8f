/* Code table, syndrome and systematic encoder */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brd_model.h"

static int next_line(FILE *file, char *line, int size) {
  while (fgets(line, size, file)) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '#' || *text == '\n' || *text == '\r' || *text == '\0') continue;
    return 1;
  }
  return 0;
}

int brd_code_load(brd_code_t *code, const char *path, char *error, int error_size) {
  FILE *file;
  char line[256];
  int z;
  int nb_cols;
  int blocks;
  int count;
  int i;
  int j;
  int r;
  uint8_t *seen;

  memset(code, 0, sizeof(*code));
  brd_gf_init();

  file = fopen(path, "r");
  if (!file) {
    snprintf(error, (size_t)error_size, "cannot open code table %s", path);
    return -1;
  }

  /* Size line */
  if (!next_line(file, line, sizeof(line)) || sscanf(line, "%d %d", &z, &nb_cols) != 2 || z < 2 ||
      z > 4095 || nb_cols < 4 || nb_cols > BRD_MAX_COLS) {
    snprintf(error, (size_t)error_size, "%s: bad size line", path);
    fclose(file);
    return -1;
  }

  code->z = z;
  code->nb_cols = nb_cols;
  code->n = nb_cols * z;
  code->k = (nb_cols - BRD_NB_ROWS) * z;
  code->m = BRD_NB_ROWS * z;
  blocks = BRD_NB_ROWS * nb_cols;
  code->shift = (uint16_t *)calloc((size_t)blocks, sizeof(uint16_t));
  code->exp_a = (uint8_t *)calloc((size_t)blocks, 1);
  code->exp_b = (uint8_t *)calloc((size_t)blocks, 1);
  code->coef = (uint8_t *)malloc((size_t)blocks * (size_t)z);
  code->var = (int32_t *)malloc((size_t)blocks * (size_t)z * sizeof(int32_t));
  seen = (uint8_t *)calloc((size_t)blocks, 1);

  /* Block lines */
  for (count = 0; count < blocks; count++) {
    int shift;
    int exp_a;
    int exp_b;
    if (!next_line(file, line, sizeof(line)) ||
        sscanf(line, "%d %d %d %d %d", &i, &j, &shift, &exp_a, &exp_b) != 5 || i < 0 ||
        i >= BRD_NB_ROWS || j < 0 || j >= nb_cols || shift < 0 || shift >= z || exp_a < 0 ||
        exp_a >= 15 || exp_b < 0 || exp_b >= 15 || seen[i * nb_cols + j]) {
      snprintf(error, (size_t)error_size, "%s: bad or repeated block line %d", path, count + 1);
      fclose(file);
      free(seen);
      brd_code_free(code);
      return -1;
    }
    seen[i * nb_cols + j] = 1;
    code->shift[i * nb_cols + j] = (uint16_t)shift;
    code->exp_a[i * nb_cols + j] = (uint8_t)exp_a;
    code->exp_b[i * nb_cols + j] = (uint8_t)exp_b;
  }
  free(seen);
  if (next_line(file, line, sizeof(line))) {
    snprintf(error, (size_t)error_size, "%s: extra lines after the table", path);
    fclose(file);
    brd_code_free(code);
    return -1;
  }
  fclose(file);

  /* Edge tables */
  for (i = 0; i < BRD_NB_ROWS; i++) {
    for (r = 0; r < z; r++) {
      for (j = 0; j < nb_cols; j++) {
        int block = i * nb_cols + j;
        size_t edge = ((size_t)i * (size_t)z + (size_t)r) * (size_t)nb_cols + (size_t)j;
        code->coef[edge] =
            brd_gf_exp_table[(code->exp_a[block] + code->exp_b[block] * (r % 15)) % 15];
        code->var[edge] = j * z + (r + code->shift[block]) % z;
      }
    }
  }
  return 0;
}

void brd_code_free(brd_code_t *code) {
  free(code->shift);
  free(code->exp_a);
  free(code->exp_b);
  free(code->coef);
  free(code->var);
  free(code->lu);
  free(code->perm);
  memset(code, 0, sizeof(*code));
}

int brd_code_coef(const brd_code_t *code, int layer, int column, int row) {
  return code->coef[((size_t)layer * (size_t)code->z + (size_t)row) * (size_t)code->nb_cols +
                    (size_t)column];
}

/* Returns the number of nonzero checks */
int brd_code_syndrome(const brd_code_t *code, const uint8_t *word, uint8_t *syndrome) {
  int row;
  int j;
  int unsatisfied = 0;

  for (row = 0; row < code->m; row++) {
    const uint8_t *coef = code->coef + (size_t)row * (size_t)code->nb_cols;
    const int32_t *var = code->var + (size_t)row * (size_t)code->nb_cols;
    int sum = 0;
    for (j = 0; j < code->nb_cols; j++) sum ^= brd_gf_mul_table[coef[j]][word[var[j]]];
    if (syndrome) syndrome[row] = (uint8_t)sum;
    unsatisfied += sum != 0;
  }
  return unsatisfied;
}

/* LU factorization of the parity part with row pivoting, L below the diagonal */
int brd_code_prepare_encoder(brd_code_t *code) {
  int size = code->m;
  int first_parity = code->nb_cols - BRD_NB_ROWS;
  int row;
  int col;
  int j;
  uint8_t *lu;
  int32_t *perm;

  if (code->lu) return 0;
  lu = (uint8_t *)calloc((size_t)size * (size_t)size, 1);
  perm = (int32_t *)malloc((size_t)size * sizeof(int32_t));

  for (row = 0; row < size; row++) {
    const uint8_t *coef = code->coef + (size_t)row * (size_t)code->nb_cols;
    const int32_t *var = code->var + (size_t)row * (size_t)code->nb_cols;
    for (j = first_parity; j < code->nb_cols; j++)
      lu[(size_t)row * (size_t)size + (size_t)(var[j] - code->k)] = coef[j];
    perm[row] = row;
  }

  for (col = 0; col < size; col++) {
    uint8_t *pivot_row;
    int pivot = col;
    int inverse;

    while (pivot < size && lu[(size_t)pivot * (size_t)size + (size_t)col] == 0) pivot++;
    if (pivot == size) {
      free(lu);
      free(perm);
      return -1;
    }
    if (pivot != col) {
      uint8_t *a = lu + (size_t)pivot * (size_t)size;
      uint8_t *b = lu + (size_t)col * (size_t)size;
      int32_t held = perm[pivot];
      for (j = 0; j < size; j++) {
        uint8_t swap = a[j];
        a[j] = b[j];
        b[j] = swap;
      }
      perm[pivot] = perm[col];
      perm[col] = held;
    }

    pivot_row = lu + (size_t)col * (size_t)size;
    inverse = brd_gf_inv_table[pivot_row[col]];
    for (row = col + 1; row < size; row++) {
      uint8_t *target = lu + (size_t)row * (size_t)size;
      const uint8_t *scale;
      int factor;
      if (target[col] == 0) continue;
      factor = brd_gf_mul_table[target[col]][inverse];
      target[col] = (uint8_t)factor;
      scale = brd_gf_mul_table[factor];
      for (j = col + 1; j < size; j++) target[j] ^= scale[pivot_row[j]];
    }
  }

  code->lu = lu;
  code->perm = perm;
  return 0;
}

/* info holds k symbols, word receives n */
void brd_code_encode(const brd_code_t *code, const uint8_t *info, uint8_t *word) {
  int size = code->m;
  int first_parity = code->nb_cols - BRD_NB_ROWS;
  int row;
  int col;
  int j;
  uint8_t *syndrome = (uint8_t *)malloc((size_t)size);
  uint8_t *work = (uint8_t *)malloc((size_t)size);

  memcpy(word, info, (size_t)code->k);
  memset(word + code->k, 0, (size_t)(code->n - code->k));

  /* Information part of the syndrome */
  for (row = 0; row < size; row++) {
    const uint8_t *coef = code->coef + (size_t)row * (size_t)code->nb_cols;
    const int32_t *var = code->var + (size_t)row * (size_t)code->nb_cols;
    int sum = 0;
    for (j = 0; j < first_parity; j++) sum ^= brd_gf_mul_table[coef[j]][word[var[j]]];
    syndrome[row] = (uint8_t)sum;
  }

  /* Forward and back substitution */
  for (row = 0; row < size; row++) {
    const uint8_t *lu_row = code->lu + (size_t)row * (size_t)size;
    int sum = syndrome[code->perm[row]];
    for (col = 0; col < row; col++) sum ^= brd_gf_mul_table[lu_row[col]][work[col]];
    work[row] = (uint8_t)sum;
  }
  for (row = size - 1; row >= 0; row--) {
    const uint8_t *lu_row = code->lu + (size_t)row * (size_t)size;
    int sum = work[row];
    for (col = row + 1; col < size; col++) sum ^= brd_gf_mul_table[lu_row[col]][work[col]];
    work[row] = brd_gf_mul_table[sum][brd_gf_inv_table[lu_row[row]]];
  }

  memcpy(word + code->k, work, (size_t)size);
  free(syndrome);
  free(work);
}
