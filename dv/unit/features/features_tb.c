#include <math.h>
#include <quadmath.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hbd_ref.h"
#include "log2_model.h"
#include "svdpi.h"
#include "verilated.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define TILES 64
#define FEATURES 32
#define FEAT_W 24
#define QUEUE_MAX 64
#define REPORTED 10

/* TILE KINDS (shared with tb_features.sv) */
enum {
  K_RANDOM = 0,
  K_ZERO,      /* every pixel at or below the pedestal: empty set */
  K_DARK,      /* noise under the threshold: empty bright set */
  K_SINGLE,    /* one bright pixel alone */
  K_SINGLE_BG, /* one bright pixel over a background under the threshold */
  K_SATURATED, /* every pixel all ones */
  K_LINE,      /* one bright row or column */
  K_EXTREME,   /* uniform pixels over the whole range */
  K_CORNER,    /* one full-scale pixel at the far corner */
  K_SCALED,    /* flat tile of a given level, for directed history */
  K_FAINT_B,   /* full-scale tile whose bright set is replaced by one pixel of 1 */
  K_SUM,       /* pixels summing to the level exactly */
  K_PAIR,      /* one bright pixel and a dimmer rest, from the FRAC_B tie list */
  KINDS
};

typedef struct {
  int tile;
  int32_t feat[FEATURES];
  uint32_t flags;
  uint32_t ties;  /* slots whose unrounded log2 value is an exact tie */
  double dbl[FEATURES];
  hbd_ref_moments_t m;
} expect_t;

static uint64_t rng_state = 0x243f6a8885a308d3ull;
static int pixel_w = 16;
static int tile_max = 512;
static uint16_t *pix;

static hbd_ref_hist_t hist[TILES];
static hbd_ref_moments_t pending[TILES];
static int pending_valid[TILES];
static int frame_tlog2;
static int frame_flagged;

static hbd_ref_moments_t last_m;
static expect_t queue[QUEUE_MAX];
static int q_head, q_count;

static long checks_passed, checks_failed;
static long tiles_checked;
static long log_features, log_exact, log_off1;
static long div_features;
static long kind_count[KINDS];
static long no_hist_tiles, hist_tiles, full_hist_tiles;
static long flag_count[FEATURES];
static double max_div_err;
static long sat_low[FEATURES], sat_high[FEATURES];

/* splitmix64 */
static uint64_t rnd64(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint32_t rnd_below(uint32_t n) { return n ? (uint32_t)(rnd64() % n) : 0; }
static double rnd_unit(void) { return (double)(rnd64() >> 11) * (1.0 / 9007199254740992.0); }

int feat_rand(int n) { return (int)rnd_below((uint32_t)n); }

void feat_init(int pw, int tmax, int seed) {
  pixel_w = pw;
  tile_max = tmax;
  rng_state ^= (uint64_t)seed * 0x9e3779b97f4a7c15ull;
  pix = (uint16_t *)malloc((size_t)tmax * (size_t)tmax * sizeof(*pix));
  memset(hist, 0, sizeof(hist));
}

/* Reset of the unit: history and tokens in flight are gone. */
void feat_reset(void) {
  memset(hist, 0, sizeof(hist));
  memset(pending_valid, 0, sizeof(pending_valid));
  q_head = 0;
  q_count = 0;
}

void feat_frame(int tlog2, int flagged) {
  frame_tlog2 = tlog2;
  frame_flagged = flagged;
  memset(pending_valid, 0, sizeof(pending_valid));
}

/* REFERENCE FEATURES
   Written from the Features section of the specification: every value is
   formed exactly in 128-bit integers or binary128 and rounded once. */
enum {
  S_LOGFLUX = 0, S_CX, S_CY, S_VARX, S_VARY, S_COV, S_ELONG,
  S_BRIGHT = 7,
  S_AREA_B = 14, S_AREA_SAT, S_PEAK, S_FRAC_B, S_DLOGFLUX, S_DLOGMIN, S_DPEAK,
  S_DCX, S_DCY, S_OFFX_B, S_OFFY_B
};

#define FEAT_MIN (-(1 << 23))
#define FEAT_MAX ((1 << 23) - 1)
#define F_CENT 23
#define F_MOM2 25
#define F_UNIT 22
#define F_LOG 18
#define F_DLOG 20

static int32_t clamp24(hbd_s128 x) { return x < FEAT_MIN ? FEAT_MIN : x > FEAT_MAX ? FEAT_MAX : (int32_t)x; }

/* RNE(num * 2^shift / den) with den > 0 */
static int32_t ref_div(hbd_s128 num, hbd_u128 den, int shift, double *dbl) {
  int neg = num < 0;
  hbd_u128 mag = (hbd_u128)(neg ? -num : num) << shift;
  hbd_u128 q = mag / den;
  hbd_u128 r = mag % den;

  if (2 * r > den || (2 * r == den && (q & 1u))) q++;
  *dbl = (double)((__float128)mag / (__float128)den) * (neg ? -1.0 : 1.0);
  return clamp24(neg ? -(hbd_s128)q : (hbd_s128)q);
}

/* log2 of a positive integer below 2^64 */
static __float128 ref_log2(hbd_u128 n) { return log2q((__float128)(uint64_t)n); }

/* A log2 value or difference is an integer or irrational, so binary128
   decides its rounding. */
static int32_t ref_log(__float128 v, int frac, double *dbl) {
  __float128 s = ldexpq(v, frac);
  __float128 r = rintq(s);

  *dbl = (double)s;
  if (r < (__float128)FEAT_MIN) return FEAT_MIN;
  if (r > (__float128)FEAT_MAX) return FEAT_MAX;
  return (int32_t)r;
}

static void ref_default(int32_t *feat, double *dbl, uint32_t *flags, int slot, int32_t value) {
  feat[slot] = value;
  dbl[slot] = value;
  *flags |= 1u << slot;
}

static void ref_set(const hbd_ref_set_t *s, int tlog2, int32_t *feat, double *dbl, uint32_t *flags,
                    int base) {
  hbd_u128 n = s->m00;
  hbd_s128 mu20, mu02, mu11;

  if (n == 0) {
    ref_default(feat, dbl, flags, base + S_LOGFLUX, FEAT_MIN);
    ref_default(feat, dbl, flags, base + S_CX, 1 << (F_CENT - 1));
    ref_default(feat, dbl, flags, base + S_CY, 1 << (F_CENT - 1));
    for (int i = S_VARX; i <= S_ELONG; i++) ref_default(feat, dbl, flags, base + i, 0);
    return;
  }

  mu20 = (hbd_s128)(n * s->m20) - (hbd_s128)(s->m10 * s->m10);
  mu02 = (hbd_s128)(n * s->m02) - (hbd_s128)(s->m01 * s->m01);
  mu11 = (hbd_s128)(n * s->m11) - (hbd_s128)(s->m10 * s->m01);

  feat[base + S_LOGFLUX] = ref_log(ref_log2(n) - 2 * tlog2, F_LOG, &dbl[base + S_LOGFLUX]);
  feat[base + S_CX] = ref_div((hbd_s128)s->m10, n, F_CENT - tlog2, &dbl[base + S_CX]);
  feat[base + S_CY] = ref_div((hbd_s128)s->m01, n, F_CENT - tlog2, &dbl[base + S_CY]);
  feat[base + S_VARX] = ref_div(mu20, n * n, F_MOM2 - 2 * tlog2, &dbl[base + S_VARX]);
  feat[base + S_VARY] = ref_div(mu02, n * n, F_MOM2 - 2 * tlog2, &dbl[base + S_VARY]);
  feat[base + S_COV] = ref_div(mu11, n * n, F_MOM2 - 2 * tlog2, &dbl[base + S_COV]);
  if (mu20 + mu02 == 0)
    ref_default(feat, dbl, flags, base + S_ELONG, 0);
  else
    feat[base + S_ELONG] = ref_div(mu20 - mu02, (hbd_u128)(mu20 + mu02), F_UNIT, &dbl[base + S_ELONG]);
}

static void ref_features(const hbd_ref_moments_t *m, const hbd_ref_hist_t *h, int tlog2,
                         int32_t *feat, uint32_t *flags, double *dbl) {
  hbd_u128 na = m->all.m00;
  hbd_u128 nb = m->bright.m00;
  int count = h ? h->count : 0;
  const hbd_ref_hist_entry_t *prev = count ? &h->e[0] : NULL;
  int prev_ok = prev && !prev->empty;
  uint64_t min = 0;

  memset(feat, 0, FEATURES * sizeof(*feat));
  memset(dbl, 0, FEATURES * sizeof(*dbl));
  *flags = 0;

  ref_set(&m->all, tlog2, feat, dbl, flags, 0);
  ref_set(&m->bright, tlog2, feat, dbl, flags, S_BRIGHT);

  feat[S_AREA_B] = (int32_t)((hbd_s128)m->nbright << (F_UNIT - 2 * tlog2));
  feat[S_AREA_SAT] = (int32_t)((hbd_s128)m->nsat << (F_UNIT - 2 * tlog2));
  feat[S_PEAK] = (int32_t)m->peak;
  dbl[S_AREA_B] = feat[S_AREA_B];
  dbl[S_AREA_SAT] = feat[S_AREA_SAT];
  dbl[S_PEAK] = feat[S_PEAK];

  if (nb == 0)
    ref_default(feat, dbl, flags, S_FRAC_B, FEAT_MIN);
  else
    feat[S_FRAC_B] = ref_log(ref_log2(nb) - ref_log2(na), F_LOG, &dbl[S_FRAC_B]);

  if (na == 0 || !prev_ok)
    ref_default(feat, dbl, flags, S_DLOGFLUX, 0);
  else
    feat[S_DLOGFLUX] = ref_log(ref_log2(na) - ref_log2(prev->m00), F_DLOG, &dbl[S_DLOGFLUX]);

  for (int i = 0; i < count; i++) {
    if (!h->e[i].empty && (min == 0 || h->e[i].m00 < min)) min = h->e[i].m00;
  }
  if (na == 0 || min == 0)
    ref_default(feat, dbl, flags, S_DLOGMIN, 0);
  else
    feat[S_DLOGMIN] = ref_log(ref_log2(na) - ref_log2(min), F_DLOG, &dbl[S_DLOGMIN]);

  if (!prev) {
    ref_default(feat, dbl, flags, S_DPEAK, 0);
  } else {
    feat[S_DPEAK] = (int32_t)m->peak - (int32_t)prev->peak;
    dbl[S_DPEAK] = feat[S_DPEAK];
  }

  if (na == 0 || !prev_ok) {
    ref_default(feat, dbl, flags, S_DCX, 0);
    ref_default(feat, dbl, flags, S_DCY, 0);
  } else {
    hbd_u128 np = prev->m00;
    hbd_s128 nx = (hbd_s128)(m->all.m10 * np) - (hbd_s128)((hbd_u128)prev->m10 * na);
    hbd_s128 ny = (hbd_s128)(m->all.m01 * np) - (hbd_s128)((hbd_u128)prev->m01 * na);
    feat[S_DCX] = ref_div(nx, na * np, F_CENT - tlog2, &dbl[S_DCX]);
    feat[S_DCY] = ref_div(ny, na * np, F_CENT - tlog2, &dbl[S_DCY]);
  }

  if (nb == 0) {
    ref_default(feat, dbl, flags, S_OFFX_B, 0);
    ref_default(feat, dbl, flags, S_OFFY_B, 0);
  } else {
    hbd_s128 nx = (hbd_s128)(m->bright.m10 * na) - (hbd_s128)(m->all.m10 * nb);
    hbd_s128 ny = (hbd_s128)(m->bright.m01 * na) - (hbd_s128)(m->all.m01 * nb);
    feat[S_OFFX_B] = ref_div(nx, na * nb, F_CENT - tlog2, &dbl[S_OFFX_B]);
    feat[S_OFFY_B] = ref_div(ny, na * nb, F_CENT - tlog2, &dbl[S_OFFY_B]);
  }
}

/* LOG2 TIES
   The table-format model of hbd_log2 (checked bit for bit in the log2 unit
   test) finds moments whose unrounded log2 value lies exactly halfway
   between two feature values. There the feature must round to even. */
#define TIES 8
#define TIE_TRIES (1l << 24)

enum { G_LOG, G_FRAC, G_DLOG, GROUPS };

static log2_model_t lmodel;
static long table_words;
static uint64_t tie_flux[TIES], tie_pair_v[TIES], tie_pair_s[TIES], tie_prev[TIES], tie_cur[TIES];
static int tie_found[GROUPS];
static long tie_checked[GROUPS], tie_up[GROUPS], tie_failed;

void feat_log2_format(int mant_f, int seg_w, int sq_w, int sum_f, int c1_f, int c2_f, int frac_w) {
  log2_model_format(&lmodel, mant_f, seg_w, sq_w, sum_f, c1_f, c2_f, frac_w);
}

void feat_log2_table(int index, uint64_t c0, uint64_t c1, uint64_t c2) {
  lmodel.c0[index] = c0;
  lmodel.c1[index] = c1;
  lmodel.c2[index] = c2;
  table_words++;
}

static int64_t model_log(uint64_t n) { return (int64_t)log2_model(&lmodel, n); }

/* 1 when v, with lmodel.frac_w fraction bits, is a tie at frac; *up tells
   whether round to even goes up */
static int is_tie(int64_t v, int frac, int *up) {
  int drop = lmodel.frac_w - frac;
  int64_t rest = v & ((INT64_C(1) << drop) - 1);
  *up = (int)((v >> drop) & 1);
  return rest == (INT64_C(1) << (drop - 1));
}

/* Ties at T = 64, half rounding up and half down. */
void feat_tie_search(void) {
  uint64_t full = (1u << pixel_w) - 1u;
  uint64_t n_max = 4096 * full;
  int64_t area = (int64_t)12 << lmodel.frac_w;
  int up;

  for (long k = 0; k < TIE_TRIES && tie_found[G_LOG] < TIES; k++) {
    uint64_t n = 1 + rnd64() % n_max;
    if (is_tie(model_log(n) - area, 18, &up) && up == (tie_found[G_LOG] & 1)) tie_flux[tie_found[G_LOG]++] = n;
  }
  for (long k = 0; k < TIE_TRIES && tie_found[G_FRAC] < TIES; k++) {
    uint64_t v = 64 + rnd64() % (full - 63);
    uint64_t rest = 1 + rnd64() % (4095 * (v - 1));
    if (is_tie(model_log(v) - model_log(v + rest), 18, &up) && up == (tie_found[G_FRAC] & 1)) {
      tie_pair_v[tie_found[G_FRAC]] = v;
      tie_pair_s[tie_found[G_FRAC]++] = rest;
    }
  }
  for (long k = 0; k < TIE_TRIES && tie_found[G_DLOG] < TIES; k++) {
    uint64_t prev = 4096 + rnd64() % (1u << 20);
    uint64_t cur = prev / 4 + rnd64() % (4 * prev);
    if (cur == 0 || cur > n_max) continue;
    if (is_tie(model_log(cur) - model_log(prev), 20, &up) && up == (tie_found[G_DLOG] & 1)) {
      tie_prev[tie_found[G_DLOG]] = prev;
      tie_cur[tie_found[G_DLOG]++] = cur;
    }
  }
}

int feat_tie_count(int group) { return tie_found[group]; }

/* Level of a tie tile: the sum for K_SUM tiles, the list index for K_PAIR. */
long long feat_tie_level(int group, int i, int second) {
  if (group == G_LOG) return (long long)tie_flux[i];
  if (group == G_FRAC) return i;
  return (long long)(second ? tie_cur[i] : tie_prev[i]);
}

static int32_t tie_round(int64_t v, int frac) {
  int drop = lmodel.frac_w - frac;
  int64_t q = v >> drop;
  if (q & 1) q++;
  return clamp24(q);
}

/* Where the unrounded value of a log2 feature is an exact tie, the expected
   value is its even neighbour instead of the rounding of the exact log2. */
static void tie_expect(expect_t *e, const hbd_ref_hist_t *h) {
  uint64_t na = (uint64_t)e->m.all.m00, nb = (uint64_t)e->m.bright.m00, min = 0;
  int64_t area = (int64_t)(2 * frame_tlog2) << lmodel.frac_w;
  int64_t value[FEATURES];
  int frac[FEATURES] = {0}, group[FEATURES] = {0};
  int up;

  e->ties = 0;
  if (na) {
    value[S_LOGFLUX] = model_log(na) - area;
    frac[S_LOGFLUX] = F_LOG;
    group[S_LOGFLUX] = G_LOG;
  }
  if (nb) {
    value[S_BRIGHT + S_LOGFLUX] = model_log(nb) - area;
    frac[S_BRIGHT + S_LOGFLUX] = F_LOG;
    group[S_BRIGHT + S_LOGFLUX] = G_LOG;
    value[S_FRAC_B] = model_log(nb) - model_log(na);
    frac[S_FRAC_B] = F_LOG;
    group[S_FRAC_B] = G_FRAC;
  }
  if (h && h->count && !((e->flags >> S_DLOGFLUX) & 1u)) {
    value[S_DLOGFLUX] = model_log(na) - model_log(h->e[0].m00);
    frac[S_DLOGFLUX] = F_DLOG;
    group[S_DLOGFLUX] = G_DLOG;
  }
  for (int i = 0; h && i < h->count; i++) {
    if (!h->e[i].empty && (min == 0 || h->e[i].m00 < min)) min = h->e[i].m00;
  }
  if (min && !((e->flags >> S_DLOGMIN) & 1u)) {
    value[S_DLOGMIN] = model_log(na) - model_log(min);
    frac[S_DLOGMIN] = F_DLOG;
    group[S_DLOGMIN] = G_DLOG;
  }

  for (int s = 0; s < FEATURES; s++) {
    if (!frac[s] || ((e->flags >> s) & 1u) || !is_tie(value[s], frac[s], &up)) continue;
    e->feat[s] = tie_round(value[s], frac[s]);
    e->ties |= 1u << s;
    tie_checked[group[s]]++;
    tie_up[group[s]] += up;
  }
}

/* PIXEL TILES */
static void gen_tile(int kind, int level, uint16_t *ped, uint16_t *sat, uint16_t *thr) {
  int t = 1 << frame_tlog2;
  size_t n = (size_t)t * (size_t)t;
  uint32_t full = (1u << pixel_w) - 1u;

  *ped = (uint16_t)rnd_below(200);
  *sat = (uint16_t)(full - rnd_below(2000));
  *thr = (uint16_t)(100 + rnd_below(full / 2));

  switch (kind) {
    case K_ZERO:
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)rnd_below(*ped + 1u);
      break;
    case K_DARK:
      *thr = (uint16_t)(300 + rnd_below(1000));
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)(*ped + rnd_below(*thr + 1u));
      break;
    case K_SINGLE:
    case K_SINGLE_BG:
    case K_CORNER: {
      size_t at = (kind == K_CORNER) ? n - 1 : rnd_below((uint32_t)n);
      for (size_t i = 0; i < n; i++) {
        pix[i] = (kind == K_SINGLE_BG) ? (uint16_t)(*ped + rnd_below(*thr + 1u)) : (uint16_t)rnd_below(*ped + 1u);
      }
      pix[at] = (kind == K_CORNER) ? (uint16_t)full
                                   : (uint16_t)(*ped + *thr + 1u + rnd_below(full - *ped - *thr));
      break;
    }
    case K_SATURATED:
      *ped = 0;
      *sat = (uint16_t)full;
      *thr = (uint16_t)rnd_below(full);
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)full;
      break;
    case K_LINE: {
      int row = rnd_below(2);
      int at = (int)rnd_below((uint32_t)t);
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)rnd_below(*ped + 1u);
      for (int k = 0; k < t; k++) {
        size_t i = row ? (size_t)at * t + k : (size_t)k * t + at;
        pix[i] = (uint16_t)(*ped + *thr + 1u + rnd_below(full - *ped - *thr));
      }
      break;
    }
    case K_EXTREME:
      *ped = (uint16_t)rnd_below(4);
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)rnd64();
      break;
    case K_SUM:
    case K_PAIR: {
      /* K_SUM spreads the level over every pixel, all of them bright when
         none is zero, so that LOGFLUX_B takes the same tie. K_PAIR puts the
         pair's bright value on one pixel and spreads the rest, at or below
         the threshold, over the others. */
      size_t at = rnd_below((uint32_t)n);
      size_t spread = (kind == K_SUM) ? n : n - 1;
      uint64_t sum = (kind == K_SUM) ? (uint64_t)level : tie_pair_s[level];
      uint64_t base = sum / spread, extra = sum % spread;
      size_t k = 0;
      *ped = 0;
      *sat = (uint16_t)full;
      if (kind == K_SUM) *thr = base ? 0 : (uint16_t)full;
      else *thr = (uint16_t)(tie_pair_v[level] - 1);
      for (size_t i = 0; i < n; i++) {
        if (kind == K_PAIR && i == at) {
          pix[i] = (uint16_t)tie_pair_v[level];
        } else {
          pix[i] = (uint16_t)(base + (k < extra ? 1 : 0));
          k++;
        }
      }
      break;
    }
    case K_FAINT_B:
      *ped = 0;
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)full;
      break;
    case K_SCALED:
      *ped = 0;
      *thr = (uint16_t)full;
      for (size_t i = 0; i < n; i++) pix[i] = (uint16_t)level;
      break;
    default: {
      /* noise background with up to four Gaussian brightenings, some with saturated cores */
      int blobs = (int)rnd_below(5);
      double amp_noise = 1.0 + rnd_below(400);
      double cx[4], cy[4], a[4], ca[4], sa[4], sx[4], sy[4];
      for (int b = 0; b < blobs; b++) {
        double ang = rnd_unit() * 3.14159265358979;
        cx[b] = rnd_unit() * t;
        cy[b] = rnd_unit() * t;
        a[b] = 50.0 + rnd_unit() * 1.3 * full;
        sx[b] = 0.4 + rnd_unit() * t / 4.0;
        sy[b] = 0.4 + rnd_unit() * t / 4.0;
        ca[b] = cos(ang);
        sa[b] = sin(ang);
      }
      for (int v = 0; v < t; v++) {
        for (int u = 0; u < t; u++) {
          double p = *ped + amp_noise * (rnd_unit() - 0.3);
          for (int b = 0; b < blobs; b++) {
            double du = u - cx[b], dv = v - cy[b];
            double x = (ca[b] * du + sa[b] * dv) / sx[b], y = (-sa[b] * du + ca[b] * dv) / sy[b];
            double e = 0.5 * (x * x + y * y);
            if (e < 40.0) p += a[b] * exp(-e);
          }
          if (p < 0) p = 0;
          if (p > full) p = full;
          pix[(size_t)v * t + u] = (uint16_t)p;
        }
      }
      break;
    }
  }
}

/* Builds one tile and queues its expected features. The testbench reads
   the moment fields back with feat_mom. */
void feat_tile(int tile, int kind, int level) {
  uint16_t ped, sat, thr;
  expect_t *e;

  gen_tile(kind, level, &ped, &sat, &thr);
  hbd_ref_tile_moments(pix, (size_t)1 << frame_tlog2, frame_tlog2, pixel_w, ped, sat, thr, &last_m);
  kind_count[kind]++;

  /* No pixel tile gives these moments, because a bright pixel is never
     fainter than the others. They drive FRAC_B below -32 in large tiles,
     where it saturates. */
  if (kind == K_FAINT_B) {
    uint32_t u = rnd_below(1u << frame_tlog2), v = rnd_below(1u << frame_tlog2);
    last_m.bright.m00 = 1;
    last_m.bright.m10 = u;
    last_m.bright.m01 = v;
    last_m.bright.m20 = (hbd_u128)u * u;
    last_m.bright.m11 = (hbd_u128)u * v;
    last_m.bright.m02 = (hbd_u128)v * v;
  }

  if (q_count == QUEUE_MAX) {
    printf("failure: expected-tile queue overflow\n");
    checks_failed++;
    return;
  }
  e = &queue[(q_head + q_count) % QUEUE_MAX];
  q_count++;
  e->tile = tile;
  e->m = last_m;
  ref_features(&last_m, frame_flagged ? NULL : &hist[tile], frame_tlog2, e->feat, &e->flags, e->dbl);
  tie_expect(e, frame_flagged ? NULL : &hist[tile]);

  if (frame_flagged || hist[tile].count == 0) {
    no_hist_tiles++;
  } else {
    hist_tiles++;
    if (hist[tile].count == HBD_REF_HIST) full_hist_tiles++;
  }
  pending[tile] = last_m;
  pending_valid[tile] = 1;
}

/* Moment fields of the last tile: 0-5 all set M00..M02, 6-11 bright set,
   12 bright count, 13 saturated count, 14 peak. */
long long feat_mom(int i) {
  const hbd_ref_set_t *s = (i < 6) ? &last_m.all : &last_m.bright;
  switch (i % 6) {
    case 0: if (i < 12) return (long long)s->m00; break;
    case 1: if (i < 12) return (long long)s->m10; break;
    case 2: if (i < 12) return (long long)s->m01; break;
    case 3: if (i < 12) return (long long)s->m20; break;
    case 4: if (i < 12) return (long long)s->m11; break;
    default: if (i < 12) return (long long)s->m02; break;
  }
  if (i == 12) return last_m.nbright;
  if (i == 13) return last_m.nsat;
  return last_m.peak;
}

/* Accepted end of frame: a flagged frame becomes the only frame kept. */
void feat_eof(int accepted) {
  if (!accepted) return;
  for (int t = 0; t < TILES; t++) {
    if (frame_flagged) hist[t].count = 0;
    if (pending_valid[t]) hbd_ref_hist_push(&hist[t], &pending[t]);
  }
}

static int is_log_slot(int s) { return s == 0 || s == 7 || s == 17 || s == 18 || s == 19; }
static int is_div_slot(int s) { return (s >= 1 && s <= 6) || (s >= 8 && s <= 13) || (s >= 21 && s <= 24); }

static void report_tile(const expect_t *e, const int32_t *got, uint32_t got_flags) {
  printf("  moments A: N=%llu M10=%llu M01=%llu M20=%llu M11=%llu M02=%llu\n",
         (unsigned long long)e->m.all.m00, (unsigned long long)e->m.all.m10,
         (unsigned long long)e->m.all.m01, (unsigned long long)e->m.all.m20,
         (unsigned long long)e->m.all.m11, (unsigned long long)e->m.all.m02);
  printf("  moments B: N=%llu M10=%llu M01=%llu M20=%llu M11=%llu M02=%llu nb=%u ns=%u peak=%u\n",
         (unsigned long long)e->m.bright.m00, (unsigned long long)e->m.bright.m10,
         (unsigned long long)e->m.bright.m01, (unsigned long long)e->m.bright.m20,
         (unsigned long long)e->m.bright.m11, (unsigned long long)e->m.bright.m02, e->m.nbright,
         e->m.nsat, e->m.peak);
  for (int s = 0; s < FEATURES; s++) {
    int bad = ((got_flags >> s) & 1u) != ((e->flags >> s) & 1u) || got[s] != e->feat[s];
    if (bad) {
      printf("  slot %2d: got %8d flag %u, expected %8d flag %u (double %.4f)\n", s, got[s],
             (got_flags >> s) & 1u, e->feat[s], (e->flags >> s) & 1u, e->dbl[s]);
    }
  }
}

/* Compares one feature token with the oldest expected tile. */
int feat_check(int tile, const svBitVecVal *data) {
  int32_t got[FEATURES];
  uint32_t got_flags = data[FEATURES * FEAT_W / 32];
  int ok = 1;
  expect_t *e;

  if (q_count == 0) {
    checks_failed++;
    printf("failure: feature token for tile %d with no tile expected\n", tile);
    return 0;
  }
  e = &queue[q_head];
  q_head = (q_head + 1) % QUEUE_MAX;
  q_count--;
  tiles_checked++;

  for (int s = 0; s < FEATURES; s++) {
    uint32_t v = 0;
    for (int b = 0; b < FEAT_W; b++) {
      int bit = s * FEAT_W + b;
      v |= ((data[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    got[s] = (int32_t)(v << 8) >> 8;
  }

  if (tile != e->tile) ok = 0;
  if (got_flags != e->flags) ok = 0;
  for (int s = 0; s < FEATURES; s++) {
    int flagged = (e->flags >> s) & 1u;
    if ((got_flags >> s) & 1u) flag_count[s]++;
    if (!flagged && e->feat[s] == FEAT_MIN) sat_low[s]++;
    if (!flagged && e->feat[s] == FEAT_MAX) sat_high[s]++;
    if (is_log_slot(s) && !flagged) {
      int32_t d = got[s] - e->feat[s];
      log_features++;
      if ((e->ties >> s) & 1u) {
        if (d != 0) {
          ok = 0;
          tie_failed++;
        } else {
          log_exact++;
        }
      } else if (d == 0) {
        log_exact++;
      } else if (d == 1 || d == -1) {
        log_off1++;
      } else {
        ok = 0;
      }
    } else {
      if (got[s] != e->feat[s]) ok = 0;
      if (is_div_slot(s) && !flagged) {
        double err = fabs((double)got[s] - e->dbl[s]);
        div_features++;
        if (err > max_div_err) max_div_err = err;
      }
    }
  }

  if (ok) {
    checks_passed++;
  } else {
    checks_failed++;
    if (checks_failed <= REPORTED) {
      printf("failure: tile token %ld (tile %d, expected tile %d) differs from the model\n",
             tiles_checked, tile, e->tile);
      report_tile(e, got, got_flags);
    }
  }
  return ok;
}

int feat_pending(void) { return q_count; }

static int ilog2(int x) {
  int n = 0;
  while (x > 1) {
    x >>= 1;
    n++;
  }
  return n;
}

void tb_fail(const char *what) {
  checks_failed++;
  if (checks_failed <= REPORTED) printf("failure: %s\n", what);
}

void tb_pass(void) { checks_passed++; }

/* checker_failures counts the bound checkers' failures, checker_reported
   those of them the checkers reported with $error. Errors the simulator
   counted beyond those come from checkers without a counter. */
void tb_finish(int latency, int checker_failures, int checker_reported) {
  int sim_errors = Verilated::threadContextp()->errorCount() - checker_reported;
  int extra_failures = checker_failures + (sim_errors > 0 ? sim_errors : 0);
  double share = log_features ? 100.0 * (double)log_exact / (double)log_features : 0.0;

  printf("latency %d cycles, %ld tile tokens compared\n", latency, tiles_checked);
  printf("tile kinds:");
  for (int k = 0; k < KINDS; k++) printf(" %ld", kind_count[k]);
  printf("\n");
  printf("history: %ld tiles without, %ld with, %ld with all 8 frames\n", no_hist_tiles, hist_tiles,
         full_hist_tiles);
  printf("defaults per slot:");
  for (int s = 0; s < 25; s++) printf(" %ld", flag_count[s]);
  printf("\n");
  printf("division features: %ld, largest error against the double %.4f LSB\n", div_features,
         max_div_err);
  printf("log2 features: %ld of %ld exact (%.4f %%), %ld off by one LSB\n", log_exact, log_features,
         share, log_off1);
  if (log_features == 0 || share < 99.9) {
    checks_failed++;
    printf("failure: fewer than 99.9 %% of log2 features are exact\n");
  } else {
    checks_passed++;
  }
  /* ties of every kind, rounding both ways */
  printf("log2 ties: F = 18 %ld (%ld up), FRAC_B %ld (%ld up), F = 20 %ld (%ld up), %ld not to even, "
         "%ld table words\n",
         tie_checked[G_LOG], tie_up[G_LOG], tie_checked[G_FRAC], tie_up[G_FRAC], tie_checked[G_DLOG],
         tie_up[G_DLOG], tie_failed, table_words);
  for (int g = 0; g < GROUPS; g++) {
    if (tie_checked[g] < TIES || tie_up[g] == 0 || tie_up[g] == tie_checked[g]) {
      checks_failed++;
      printf("failure: too few log2 ties of group %d\n", g);
    } else {
      checks_passed++;
    }
  }
  if (table_words != lmodel.segments) {
    checks_failed++;
    printf("failure: %ld log2 table words loaded\n", table_words);
  }

  /* the stated clamps must have been reached */
  printf("saturated: FRAC_B %ld low, DLOGFLUX %ld low %ld high, DLOGMIN %ld low %ld high\n",
         sat_low[S_FRAC_B], sat_low[S_DLOGFLUX], sat_high[S_DLOGFLUX], sat_low[S_DLOGMIN],
         sat_high[S_DLOGMIN]);
  if (!sat_low[S_DLOGFLUX] || !sat_high[S_DLOGFLUX] || !sat_low[S_DLOGMIN] || !sat_high[S_DLOGMIN] ||
      (2 * ilog2(tile_max) + pixel_w > 32 && !sat_low[S_FRAC_B])) {
    checks_failed++;
    printf("failure: a feature clamp was never reached\n");
  } else {
    checks_passed++;
  }
  if (extra_failures) printf("failure: %d assertion failures in the bound checkers\n", extra_failures);
  checks_failed += extra_failures;
  printf("%ld passed, %ld failed\n", checks_passed, checks_failed);
  fflush(stdout);
  free(pix);
  exit(checks_failed ? 1 : 0);
}

#ifdef __cplusplus
}
#endif
