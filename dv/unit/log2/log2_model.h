#ifndef LOG2_MODEL_H
#define LOG2_MODEL_H

#include <stdint.h>

#define LOG2_MODEL_SEGMENTS_MAX 4096

// The testbench loads the table from hbd_log2_rom and the format from
// hbd_arith.vh.
typedef struct {
  int mant_f, seg_w, sq_w, sum_f, c1_f, c2_f, frac_w;
  int segments;
  uint64_t c0[LOG2_MODEL_SEGMENTS_MAX];
  uint64_t c1[LOG2_MODEL_SEGMENTS_MAX];
  uint64_t c2[LOG2_MODEL_SEGMENTS_MAX];  // -c2, unsigned
} log2_model_t;

static inline void log2_model_format(log2_model_t *m, int mant_f, int seg_w, int sq_w, int sum_f,
                                     int c1_f, int c2_f, int frac_w) {
  m->mant_f = mant_f;
  m->seg_w = seg_w;
  m->sq_w = sq_w;
  m->sum_f = sum_f;
  m->c1_f = c1_f;
  m->c2_f = c2_f;
  m->frac_w = frac_w;
  m->segments = 1 << seg_w;
}

// y = floor(log2 x) * 2^frac_w + fraction, for x > 0 below 2^(mant_f + 1)
static inline uint64_t log2_model(const log2_model_t *m, uint64_t x) {
  int msb = 63 - __builtin_clzll(x);
  int t_w = m->mant_f - m->seg_w;
  uint64_t mant = (x - (1ull << msb)) << (m->mant_f - msb);
  uint64_t index = mant >> t_w;
  uint64_t t = mant & ((1ull << t_w) - 1);
  uint64_t linear = (uint64_t)(((unsigned __int128)m->c1[index] * t) >> (m->c1_f + t_w - m->sum_f));
  uint64_t top = t >> (t_w - m->sq_w);
  uint64_t square = (top * top) >> m->sq_w;
  uint64_t curve = (m->c2[index] * square) >> (m->c2_f + m->sq_w - m->sum_f);
  uint64_t round = 1ull << (m->sum_f - m->frac_w - 1);
  uint64_t sum = (m->c0[index] + round + linear - curve) & ((2ull << m->sum_f) - 1);
  uint64_t frac_mask = (1ull << m->frac_w) - 1;
  uint64_t frac = (sum >> m->sum_f) ? frac_mask : (sum >> (m->sum_f - m->frac_w)) & frac_mask;
  return ((uint64_t)msb << m->frac_w) | frac;
}

#endif
