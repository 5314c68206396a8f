/* Seeded generator and portable elementary functions */
#include <math.h>

#include "brd_model.h"

/* Keep every rounding step, so sectors are the same on hosts with fused multiply-add. */
#if defined(__GNUC__) && !defined(__clang__)
#pragma GCC optimize("fp-contract=off")
#endif
#if defined(__clang__)
#pragma STDC FP_CONTRACT OFF
#endif

static uint64_t splitmix64(uint64_t *state) {
  uint64_t value;
  *state += 0x9E3779B97F4A7C15ull;
  value = *state;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

static uint64_t rotl(uint64_t value, int bits) { return (value << bits) | (value >> (64 - bits)); }

void brd_rng_seed(brd_rng_t *rng, uint64_t seed, uint64_t stream) {
  uint64_t state = seed ^ (stream * 0xD1342543DE82EF95ull);
  int i;

  for (i = 0; i < 4; i++) rng->s[i] = splitmix64(&state);
  rng->has_spare = 0;
  rng->spare = 0.0;
}

/* xoshiro256** */
uint64_t brd_rng_next(brd_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;

  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double brd_rng_uniform(brd_rng_t *rng) {
  return (double)(brd_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Polar form of Box-Muller */
double brd_rng_gauss(brd_rng_t *rng) {
  double u;
  double v;
  double s;
  double factor;

  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  do {
    u = 2.0 * brd_rng_uniform(rng) - 1.0;
    v = 2.0 * brd_rng_uniform(rng) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  factor = sqrt(-2.0 * brd_log(s) / s);
  rng->spare = v * factor;
  rng->has_spare = 1;
  return u * factor;
}

/*
 * The C library's log and exp may differ in the last bit between versions, which
 * can move a quantized reliability. These use only correctly rounded operations.
 */
static const double LN2 = 0.69314718055994530942;

double brd_log(double x) {
  int exponent;
  double mantissa = frexp(x, &exponent);
  double t;
  double t2;
  double power;
  double sum = 0.0;
  int k;

  if (mantissa < 0.70710678118654752440) {
    mantissa *= 2.0;
    exponent--;
  }
  t = (mantissa - 1.0) / (mantissa + 1.0);
  t2 = t * t;
  power = t;
  for (k = 0; k < 14; k++) {
    sum += power / (double)(2 * k + 1);
    power *= t2;
  }
  return 2.0 * sum + (double)exponent * LN2;
}

double brd_exp(double x) {
  double scaled = x / LN2;
  int whole = (int)(scaled < 0.0 ? scaled - 0.5 : scaled + 0.5);
  double rest = x - (double)whole * LN2;
  double term = 1.0;
  double sum = 1.0;
  int k;

  for (k = 1; k < 24; k++) {
    term *= rest / (double)k;
    sum += term;
  }
  return ldexp(sum, whole);
}
