#include <quadmath.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "log2_model.h"
#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_INST 3
#define SEGMENTS 1024
#define SEG_BITS 10
#define BOUND_LOG2 32  // |y - log2 x| must stay below 2^-BOUND_LOG2
#define ROUNDINGS 2

// binary points of the log2 features
static const int round_frac[ROUNDINGS] = {18, 20};

static uint64_t rng_state = 0xbb67ae8584caa73bull;
static long checks_passed;
static long checks_failed;
static long outputs;
static long misrounded[ROUNDINGS];
static long undecided;
static double worst_error;  // in units of 2^-BOUND_LOG2
static uint64_t worst_x;
static int worst_inst;
static long model_mismatches;
static long ties[ROUNDINGS];
static long table_words;
static log2_model_t model;
static long segment_hits[MAX_INST][SEGMENTS];
static int segment_ends[MAX_INST][SEGMENTS];  // bit 0: first word, bit 1: last word

// splitmix64
uint64_t log2_rand64(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int msb_index(uint64_t x) {
  int n = -1;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

void log2_format(int mant_f, int seg_w, int sq_w, int sum_f, int c1_f, int c2_f, int frac_w) {
  log2_model_format(&model, mant_f, seg_w, sq_w, sum_f, c1_f, c2_f, frac_w);
}

void log2_table(int index, uint64_t c0, uint64_t c1, uint64_t c2) {
  model.c0[index] = c0;
  model.c1[index] = c1;
  model.c2[index] = c2;
  table_words++;
}

void tb_pass(void) { checks_passed++; }

void tb_fail(const char* what) {
  checks_failed++;
  if (checks_failed <= 10) printf("failure: %s\n", what);
}

// Checks y * 2^-frac_w against log2(x) in binary128, and compares the
// rounding of y at each feature binary point with the correctly rounded value.
void log2_check(int inst, uint64_t x, uint64_t y, int frac_w) {
  __float128 exact = log2q((__float128)x);
  __float128 got = ldexpq((__float128)y, -frac_w);
  double error = (double)ldexpq(fabsq(got - exact), BOUND_LOG2);
  int msb = msb_index(x);

  outputs++;
  if (x == 0) {
    tb_fail("zero input issued");
    return;
  }

  // segment of the normalized input, from its bits below the leading one
  if (msb >= SEG_BITS) {
    uint64_t below = x - (1ull << msb);
    int segment = (int)(below >> (msb - SEG_BITS));
    uint64_t offset = below & ((1ull << (msb - SEG_BITS)) - 1);
    segment_hits[inst][segment]++;
    if (offset == 0) segment_ends[inst][segment] |= 1;
    if (offset == (1ull << (msb - SEG_BITS)) - 1 && msb > SEG_BITS) segment_ends[inst][segment] |= 2;
  }

  for (int k = 0; k < ROUNDINGS; k++) {
    int drop = frac_w - round_frac[k];
    uint64_t rounded = y >> drop;
    uint64_t rest = y & ((1ull << drop) - 1);
    __float128 scaled = ldexpq(exact, round_frac[k]);
    __float128 correct = floorq(scaled + 0.5Q);
    if (rest > (1ull << (drop - 1)) || (rest == (1ull << (drop - 1)) && (rounded & 1))) rounded++;
    if (fabsq(scaled - floorq(scaled) - 0.5Q) < 1e-20Q) undecided++;
    if (rest == (1ull << (drop - 1))) ties[k]++;
    if ((__float128)rounded != correct) misrounded[k]++;
  }

  // the table-format model must give the same bits
  if (y != log2_model(&model, x)) {
    model_mismatches++;
    if (model_mismatches <= 10) {
      printf("model differs: inst %d x=%llu y=%010llx model=%010llx\n", inst, (unsigned long long)x,
             (unsigned long long)y, (unsigned long long)log2_model(&model, x));
    }
  }

  if (error > worst_error) {
    worst_error = error;
    worst_x = x;
    worst_inst = inst;
  }
  if (error < 1.0) {
    checks_passed++;
    return;
  }
  checks_failed++;
  if (checks_failed <= 10) {
    printf("error above 2^-%d: inst %d x=%llu y=%010llx error=%.3f x 2^-%d\n", BOUND_LOG2, inst,
           (unsigned long long)x, (unsigned long long)y, error, BOUND_LOG2);
  }
}

void tb_add_failures(int count) { checks_failed += count; }

void tb_finish(void) {

  // every segment needs its first and last word and a few points between
  for (int inst = 0; inst < MAX_INST; inst++) {
    int thin = 0;
    for (int s = 0; s < SEGMENTS; s++) {
      if (segment_hits[inst][s] < 8 || segment_ends[inst][s] != 3) thin++;
    }
    if (thin) {
      printf("instance %d: %d segments without both ends and 8 points\n", inst, thin);
      checks_failed++;
    } else {
      checks_passed++;
    }
  }

  // the log2 features must round correctly far more often than 99.9 %
  for (int k = 0; k < ROUNDINGS; k++) {
    if (misrounded[k] * 1000 >= outputs) {
      checks_failed++;
    } else {
      checks_passed++;
    }
  }
  if (undecided) {
    checks_failed++;
  } else {
    checks_passed++;
  }
  if (model_mismatches || table_words != SEGMENTS) {
    checks_failed++;
  } else {
    checks_passed++;
  }

  printf("largest error %.4f x 2^-%d (instance %d, x=%llu), %ld undecided\n", worst_error, BOUND_LOG2,
         worst_inst, (unsigned long long)worst_x, undecided);
  for (int k = 0; k < ROUNDINGS; k++) {
    printf("F = %d: %ld of %ld outputs round differently from log2 x, %ld exact ties\n", round_frac[k],
           misrounded[k], outputs, ties[k]);
  }
  printf("%ld outputs differ from the table-format model, %ld table words loaded\n", model_mismatches,
         table_words);
  printf("%ld passed, %ld failed\n", checks_passed, checks_failed);
  fflush(stdout);
  exit(checks_failed ? 1 : 0);
}

#ifdef __cplusplus
}
#endif
