#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

static uint64_t rng_state = 0x243f6a8885a308d3ull;
static long checks_passed;
static long checks_failed;

// splitmix64
uint64_t mul_rand64(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void mul_seed(uint64_t seed) { rng_state = seed; }

// Compares the product of a and b, taken as unsigned __int128, with the
// design's p_w-bit result given as two 64-bit halves.
void mul_check(int shape, int a_w, int b_w, uint64_t a, uint64_t b, uint64_t p_lo, uint64_t p_hi) {
  u128 expect = (u128)a * (u128)b;
  int p_w = a_w + b_w;
  u128 got = ((u128)p_hi << 64) | p_lo;
  u128 mask = p_w >= 128 ? ~(u128)0 : (((u128)1 << p_w) - 1);

  if ((got & mask) == expect && (expect & ~mask) == 0) {
    checks_passed++;
    return;
  }
  checks_failed++;
  if (checks_failed <= 10) {
    printf("mismatch shape %d (%dx%d): a=%016llx b=%016llx expect=%016llx%016llx got=%016llx%016llx\n",
           shape, a_w, b_w, (unsigned long long)a, (unsigned long long)b,
           (unsigned long long)(uint64_t)(expect >> 64), (unsigned long long)(uint64_t)expect,
           (unsigned long long)p_hi, (unsigned long long)p_lo);
  }
}

void tb_fail(const char* what) {
  checks_failed++;
  if (checks_failed <= 10) printf("failure: %s\n", what);
}

void tb_add_failures(int count) { checks_failed += count; }

void tb_finish(void) {
  printf("%ld passed, %ld failed\n", checks_passed, checks_failed);
  fflush(stdout);
  exit(checks_failed ? 1 : 0);
}

#ifdef __cplusplus
}
#endif
