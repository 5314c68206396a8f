/* GF(16) over x^4 + x + 1 */
#include "brd_model.h"

uint8_t brd_gf_mul_table[BRD_Q][BRD_Q];
uint8_t brd_gf_inv_table[BRD_Q];
uint8_t brd_gf_exp_table[15];
uint8_t brd_gf_log_table[BRD_Q];

static int gf_ready;

/* Shift-and-add product, reduced by x^4 = x + 1 */
int brd_gf_mul_slow(int a, int b) {
  int product = 0;
  int bit;

  for (bit = 0; bit < 4; bit++) {
    if ((b >> bit) & 1) product ^= a << bit;
  }
  for (bit = 6; bit >= 4; bit--) {
    if ((product >> bit) & 1) product ^= 0x13 << (bit - 4);
  }
  return product;
}

void brd_gf_init(void) {
  int a;
  int b;
  int e;
  int power = 1;

  if (gf_ready) return;

  for (e = 0; e < 15; e++) {
    brd_gf_exp_table[e] = (uint8_t)power;
    brd_gf_log_table[power] = (uint8_t)e;
    power = brd_gf_mul_slow(power, 2);
  }
  brd_gf_log_table[0] = 0;

  for (a = 0; a < BRD_Q; a++) {
    for (b = 0; b < BRD_Q; b++) {
      if (a == 0 || b == 0)
        brd_gf_mul_table[a][b] = 0;
      else
        brd_gf_mul_table[a][b] = brd_gf_exp_table[(brd_gf_log_table[a] + brd_gf_log_table[b]) % 15];
    }
  }

  brd_gf_inv_table[0] = 0;
  for (a = 1; a < BRD_Q; a++)
    brd_gf_inv_table[a] = brd_gf_exp_table[(15 - brd_gf_log_table[a]) % 15];

  gf_ready = 1;
}
