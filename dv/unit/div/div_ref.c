#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128 s128;

#define Q_W 24
#define MAX_INST 4
#define MAX_DIRECTED 4096

typedef struct {
  s128 num;
  u128 den;
  int shift;
} div_op;

static uint64_t rng_state = 0x6a09e667f3bcc908ull;
static long checks_passed;
static long checks_failed;
static long sat_seen;
static long ties_seen;
static div_op directed[MAX_INST][MAX_DIRECTED];
static int directed_n[MAX_INST];
static int inst_num_w[MAX_INST];
static int inst_den_w[MAX_INST];

// splitmix64
static uint64_t rnd64(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static u128 rnd128(void) { return ((u128)rnd64() << 64) | rnd64(); }

static u128 mask_bits(int bits) { return bits >= 128 ? ~(u128)0 : (((u128)1 << bits) - 1); }

// random value of exactly `bits` significant bits (0 gives 0)
static u128 rnd_len(int bits) {
  if (bits <= 0) return 0;
  return (rnd128() & mask_bits(bits)) | ((u128)1 << (bits - 1));
}

static int bit_len(u128 x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

static uint32_t rnd_below(uint32_t n) { return (uint32_t)(rnd64() % n); }

int div_rand_below(int n) { return (int)rnd_below((uint32_t)n); }

// Reference: exact quotient and remainder of |num| * 2^shift by den in
// 128-bit integers, rounded once to nearest with ties to even, then clamped.
static void reference(s128 num, u128 den, int shift, int32_t* q, int* sat, int* tie) {
  int neg = num < 0;
  u128 mag = neg ? (u128)(-(num + 1)) + 1 : (u128)num;
  u128 x = mag << shift;
  u128 quo = x / den;
  u128 rem = x % den;
  u128 twice = rem << 1;
  u128 limit = neg ? ((u128)1 << (Q_W - 1)) : (((u128)1 << (Q_W - 1)) - 1);

  *tie = twice == den;
  if (twice > den || (twice == den && (quo & 1))) quo++;
  if (quo > limit) {
    *sat = 1;
    *q = neg ? -(1 << (Q_W - 1)) : (1 << (Q_W - 1)) - 1;
  } else {
    *sat = 0;
    *q = neg ? -(int32_t)quo : (int32_t)quo;
  }
}

static void to_vec(u128 x, svBitVecVal* v) {
  for (int i = 0; i < 4; i++) v[i] = (svBitVecVal)(x >> (32 * i));
}

static u128 from_vec(const svBitVecVal* v) {
  u128 x = 0;
  for (int i = 3; i >= 0; i--) x = (x << 32) | v[i];
  return x;
}

// DIRECTED CASES
static void add(int inst, s128 num, u128 den, int shift) {
  int nw = inst_num_w[inst];
  int dw = inst_den_w[inst];
  s128 num_max = (s128)mask_bits(nw - 1);
  s128 num_min = -num_max - 1;

  if (directed_n[inst] >= MAX_DIRECTED) {
    fprintf(stderr, "directed list full\n");
    exit(2);
  }
  if (den == 0 || den > mask_bits(dw) || num > num_max || num < num_min) {
    fprintf(stderr, "directed case outside the operand widths\n");
    exit(2);
  }
  directed[inst][directed_n[inst]].num = num;
  directed[inst][directed_n[inst]].den = den;
  directed[inst][directed_n[inst]].shift = shift;
  directed_n[inst]++;
}

// Adds num/den pairs whose value num * 2^shift / den is exactly p / r,
// and the same nudged by +-1 in the numerator, with a divisor filling
// about `den_bits` bits.
static void add_rational(int inst, s128 p, u128 r, int shift, int den_bits) {
  int nw = inst_num_w[inst];
  int scale_bits = den_bits - bit_len(r) - shift;
  int room = nw - 2 - bit_len(p < 0 ? (u128)(-p) : (u128)p);
  u128 scale;

  if (scale_bits > room) scale_bits = room;
  if (scale_bits < 1) scale_bits = 1;
  scale = rnd_len(scale_bits) | 1;
  if (bit_len(r) + shift + bit_len(scale) > inst_den_w[inst]) return;
  add(inst, p * (s128)scale, r * scale << shift, shift);
  add(inst, p * (s128)scale + 1, r * scale << shift, shift);
  add(inst, p * (s128)scale - 1, r * scale << shift, shift);
}

int div_directed_build(int inst, int num_w, int den_w) {
  const s128 lim = (s128)1 << (Q_W - 1);
  const int shifts[] = {0, 1, 7, 22, 23, 31};
  s128 num_max = (s128)mask_bits(num_w - 1);
  u128 den_max = mask_bits(den_w);

  inst_num_w[inst] = num_w;
  inst_den_w[inst] = den_w;
  directed_n[inst] = 0;

  // divisor one and the widest operands
  for (int s = 0; s < 6; s++) {
    int sh = shifts[s];
    add(inst, 0, 1, sh);
    add(inst, 1, 1, sh);
    add(inst, -1, 1, sh);
    add(inst, num_max, 1, sh);
    add(inst, -num_max - 1, 1, sh);
    add(inst, num_max, den_max, sh);
    add(inst, -num_max - 1, den_max, sh);
    add(inst, num_max, den_max - 1, sh);
    add(inst, -num_max, den_max, sh);
    add(inst, 0, den_max, sh);
    add(inst, 1, den_max, sh);
    add(inst, -1, den_max, sh);
    add(inst, num_max, (u128)1 << (den_w - 1), sh);
    add(inst, -num_max - 1, (u128)1 << (den_w - 1), sh);
  }
  for (int sh = 0; sh < 32; sh++) {
    add(inst, 1, 1, sh);
    add(inst, -1, 1, sh);
    add(inst, 3, 2, sh);
    add(inst, -3, 2, sh);
  }
  add(inst, lim - 1, 1, 0);
  add(inst, lim, 1, 0);
  add(inst, -lim, 1, 0);
  add(inst, -lim - 1, 1, 0);

  // numerators with long runs of zero low bits, which carry through the
  // whole negation, over divisors that make the value exact or a tie
  for (int j = 0; j < num_w - 2; j++) {
    int dj = j < den_w ? j : den_w - 1;
    add(inst, -((s128)1 << j), (u128)1 << dj, 0);
    add(inst, -((s128)3 << (j > 0 ? j - 1 : 0)), (u128)1 << dj, 0);
    add(inst, (s128)1 << j, (u128)1 << dj, 0);
    if (j + 1 < den_w) add(inst, -((s128)5 << (j > 1 ? j - 2 : 0)), (u128)1 << (j + 1), 0);
  }

  // small ties and roundings to zero
  for (int n = -9; n <= 9; n++) {
    add(inst, n, 2, 0);
    add(inst, n, 3, 0);
    add(inst, n, 4, 0);
  }

  for (int k = 0; k < 4; k++) {
    int sh = k == 0 ? 0 : k == 1 ? 22 : k == 2 ? 5 : 13;
    int den_bits = k < 2 ? den_w : 40;

    // zero remainder
    add_rational(inst, 0, 1, sh, den_bits);
    add_rational(inst, 12345, 1, sh, den_bits);
    add_rational(inst, -12345, 1, sh, den_bits);
    add_rational(inst, lim - 1, 1, sh, den_bits);
    add_rational(inst, -lim, 1, sh, den_bits);

    // exact ties at even and odd quotients, both signs
    for (int m = 0; m < 6; m++) {
      add_rational(inst, 2 * m + 1, 2, sh, den_bits);
      add_rational(inst, -(2 * m + 1), 2, sh, den_bits);
    }
    add_rational(inst, 2 * 1000000 + 1, 2, sh, den_bits);
    add_rational(inst, 2 * 1000001 + 1, 2, sh, den_bits);
    add_rational(inst, -(2 * 1000000 + 1), 2, sh, den_bits);
    add_rational(inst, -(2 * 1000001 + 1), 2, sh, den_bits);

    // saturation edges: values around 2^23 - 1, 2^23 - 1/2, 2^23,
    // 2^23 + 1/2 and 2^23 + 1 on both sides
    add_rational(inst, 2 * (lim - 1), 2, sh, den_bits);
    add_rational(inst, 2 * lim - 1, 2, sh, den_bits);
    add_rational(inst, 2 * lim, 2, sh, den_bits);
    add_rational(inst, 2 * lim + 1, 2, sh, den_bits);
    add_rational(inst, 2 * lim + 2, 2, sh, den_bits);
    add_rational(inst, -2 * (lim - 1), 2, sh, den_bits);
    add_rational(inst, -(2 * lim - 1), 2, sh, den_bits);
    add_rational(inst, -2 * lim, 2, sh, den_bits);
    add_rational(inst, -(2 * lim + 1), 2, sh, den_bits);
    add_rational(inst, -(2 * lim + 2), 2, sh, den_bits);
    add_rational(inst, 4 * lim - 3, 4, sh, den_bits);
    add_rational(inst, -(4 * lim + 3), 4, sh, den_bits);

    // the internal overflow bound |q| = 2^24
    add_rational(inst, 4 * lim - 1, 2, sh, den_bits);
    add_rational(inst, 2 * lim, 1, sh, den_bits);
    add_rational(inst, -(4 * lim - 1), 2, sh, den_bits);
    add_rational(inst, -2 * lim, 1, sh, den_bits);
  }
  return directed_n[inst];
}

void div_directed(int inst, int k, svBitVecVal* num, svBitVecVal* den, int* shift) {
  to_vec((u128)directed[inst][k].num, num);
  to_vec(directed[inst][k].den, den);
  *shift = directed[inst][k].shift;
}

// RANDOM CASES
void div_random(int inst, svBitVecVal* num, svBitVecVal* den, int* shift) {
  int nw = inst_num_w[inst];
  int dw = inst_den_w[inst];
  int kind = (int)rnd_below(10);
  int sh = rnd_below(10) == 0 ? 23 + (int)rnd_below(9) : (int)rnd_below(23);
  u128 d;
  u128 mag;
  int neg = (int)(rnd64() & 1);
  s128 n;

  if (kind < 6) {
    // quotient magnitudes spread over 0 to 2^25
    int q_bits = (int)rnd_below(26);
    d = rnd_len(1 + (int)rnd_below(dw));
    if (rnd_below(4) == 0) d |= mask_bits((int)rnd_below(bit_len(d)));
    mag = (rnd_len(q_bits) * d + (rnd128() % d)) >> sh;
    if (rnd_below(8) == 0) mag = (rnd_len(q_bits) * d) >> sh;
    mag &= mask_bits(nw - 1);
    if (rnd_below(8) == 0) {
      // trailing zeros in both operands
      int num_zeros = (int)rnd_below(nw - 1);
      int den_zeros = (int)rnd_below(dw);
      mag = (rnd_len(1 + (int)rnd_below(26)) << num_zeros) & mask_bits(nw - 1);
      d = rnd_len(1 + (int)rnd_below(4)) << den_zeros;
      if (d > mask_bits(dw)) d = (u128)1 << den_zeros;
    }
  } else if (kind < 8) {
    d = rnd128() & mask_bits(dw);
    mag = rnd128() & mask_bits(nw - 1);
    sh = (int)rnd_below(32);
  } else if (kind < 9) {
    d = rnd_len(1 + (int)rnd_below(dw));
    mag = rnd_len((int)rnd_below(nw));
    sh = (int)rnd_below(32);
  } else {
    // ties and near ties: |value| = (2m + 1) / 2, nudged by one sometimes
    u128 scale;
    int m_bits = (int)rnd_below(25);
    int scale_bits = 1 + (int)rnd_below(dw - 2 - sh > 1 ? dw - 2 - sh : 1);
    if (scale_bits > nw - 3 - m_bits) scale_bits = nw - 3 - m_bits;
    if (scale_bits < 1) scale_bits = 1;
    scale = rnd_len(scale_bits);
    d = (scale << 1) << sh;
    if (bit_len(d) > dw) {
      sh = 0;
      d = scale << 1;
    }
    mag = (2 * rnd_len(m_bits) + 1) * scale;
    if (rnd_below(3) == 0) mag += 1;
    if (rnd_below(3) == 0 && mag > 1) mag -= 2;
    mag &= mask_bits(nw - 1);
  }
  if (d == 0) d = 1;
  n = neg ? -(s128)mag : (s128)mag;
  if (neg && rnd_below(64) == 0) n = -(s128)mask_bits(nw - 1) - 1;
  to_vec((u128)n, num);
  to_vec(d, den);
  *shift = sh;
}

void tb_fail(const char* what);

// CHECK
void div_check(int inst, const svBitVecVal* num, const svBitVecVal* den, int shift, int q, int sat) {
  int nw = inst_num_w[inst];
  u128 raw = from_vec(num) & mask_bits(nw);
  s128 n = (raw >> (nw - 1)) & 1 ? (s128)(raw | ~mask_bits(nw)) : (s128)raw;
  u128 d = from_vec(den) & mask_bits(inst_den_w[inst]);
  int32_t expect_q;
  int expect_sat;
  int tie;
  int32_t got_q = (int32_t)((uint32_t)q << (32 - Q_W)) >> (32 - Q_W);

  if (d == 0) {
    tb_fail("zero divisor issued");
    return;
  }
  reference(n, d, shift, &expect_q, &expect_sat, &tie);
  sat_seen += expect_sat;
  ties_seen += tie;
  if (got_q == expect_q && (sat != 0) == (expect_sat != 0)) {
    checks_passed++;
    return;
  }
  checks_failed++;
  if (checks_failed <= 10) {
    printf("mismatch inst %d: num=%016llx%016llx den=%016llx%016llx shift=%d expect q=%d sat=%d got q=%d sat=%d\n",
           inst, (unsigned long long)(uint64_t)((u128)n >> 64), (unsigned long long)(uint64_t)n,
           (unsigned long long)(uint64_t)(d >> 64), (unsigned long long)(uint64_t)d, shift, expect_q, expect_sat,
           got_q, sat);
  }
}

void tb_fail(const char* what) {
  checks_failed++;
  if (checks_failed <= 10) printf("failure: %s\n", what);
}

void tb_add_failures(int count) { checks_failed += count; }

void tb_finish(void) {
  printf("saturated %ld, exact ties %ld\n", sat_seen, ties_seen);
  printf("%ld passed, %ld failed\n", checks_passed, checks_failed);
  fflush(stdout);
  exit(checks_failed ? 1 : 0);
}

#ifdef __cplusplus
}
#endif
