#include "hbd_ref.h"

#include <quadmath.h>
#include <string.h>

#define FEAT_MIN (-(1 << 23))
#define FEAT_MAX ((1 << 23) - 1)
#define F_LOG   18   /* LOGFLUX, FRAC_B */
#define F_DLOG  20   /* DLOGFLUX, DLOGMIN */
#define F_POS   23   /* centroids and their shifts */
#define F_VAR   25   /* variances and covariance */
#define F_RATIO 22   /* elongation and areas */

enum {
  S_LOGFLUX = 0, S_CX, S_CY, S_VARX, S_VARY, S_COV, S_ELONG,
  S_BRIGHT = 7,
  S_AREA_B = 14, S_AREA_SAT, S_PEAK, S_FRAC_B, S_DLOGFLUX, S_DLOGMIN, S_DPEAK,
  S_DCX, S_DCY, S_OFFX_B, S_OFFY_B
};

int hbd_ref_feature_frac(int slot) {
  static const int frac[32] = {
      F_LOG,   F_POS,  F_POS, F_VAR,  F_VAR,  F_VAR, F_RATIO,
      F_LOG,   F_POS,  F_POS, F_VAR,  F_VAR,  F_VAR, F_RATIO,
      F_RATIO, F_RATIO, 0,    F_LOG,  F_DLOG, F_DLOG, 0,
      F_POS,   F_POS,  F_POS, F_POS};

  return slot >= 0 && slot < 32 ? frac[slot] : 0;
}

static int32_t clamp24(hbd_s128 x) {
  if (x < FEAT_MIN) return FEAT_MIN;
  if (x > FEAT_MAX) return FEAT_MAX;
  return (int32_t)x;
}

/* The double value saturates like the feature, so that the rounding figures
   and the double ensemble see the feature the specification defines. */
static double clamp_dbl(double v) {
  if (v < (double)FEAT_MIN) return (double)FEAT_MIN;
  if (v > (double)FEAT_MAX) return (double)FEAT_MAX;
  return v;
}

/* RNE(num * 2^frac / den), den > 0. The shifted numerator stays below 2^120
   for every build, so no step overflows. */
static int32_t div_rne(hbd_s128 num, hbd_u128 den, int frac, double *dbl) {
  int neg = num < 0;
  hbd_u128 mag = (hbd_u128)(neg ? -num : num) << frac;
  hbd_u128 q = mag / den;
  hbd_u128 r = mag - q * den;
  long double exact = ((long double)mag) / (long double)den;

  if (r > den - r || (r == den - r && (q & 1u))) q++;
  *dbl = clamp_dbl((double)(neg ? -exact : exact));
  return clamp24(neg ? -(hbd_s128)q : (hbd_s128)q);
}

/* Exact log2 of a positive integer. log2 of an integer or a ratio of
   integers is either an integer or irrational, so a quad-precision value
   always decides the rounding. */
static __float128 log2_exact(hbd_u128 n) {
  int e = 0;
  while (n >> 112) {
    n >>= 1;
    e++;
  }
  return log2q((__float128)n) + e;
}

static int32_t log_rne(__float128 v, int frac, double *dbl) {
  __float128 s = v * (__float128)(1 << frac);
  __float128 r = rintq(s);

  *dbl = clamp_dbl((double)s);
  if (r < (__float128)FEAT_MIN) return FEAT_MIN;
  if (r > (__float128)FEAT_MAX) return FEAT_MAX;
  return (int32_t)r;
}

/* SHAPE FEATURES OF ONE SET (slots 0 to 6 relative) */
static void set_features(const hbd_ref_set_t *s, int tile_log2, int32_t *feat, double *dbl,
                         uint32_t *flags, int base) {
  hbd_u128 n = s->m00;

  if (n == 0) {
    feat[base + S_LOGFLUX] = FEAT_MIN;
    feat[base + S_CX] = 1 << (F_POS - 1);
    feat[base + S_CY] = 1 << (F_POS - 1);
    for (int i = S_VARX; i <= S_ELONG; i++) feat[base + i] = 0;
    for (int i = S_LOGFLUX; i <= S_ELONG; i++) {
      dbl[base + i] = feat[base + i];
      *flags |= 1u << (base + i);
    }
    return;
  }

  hbd_s128 mu20 = (hbd_s128)(n * s->m20 - s->m10 * s->m10);
  hbd_s128 mu02 = (hbd_s128)(n * s->m02 - s->m01 * s->m01);
  hbd_s128 mu11 = (hbd_s128)(n * s->m11) - (hbd_s128)(s->m10 * s->m01);
  hbd_u128 den1 = n << tile_log2;
  hbd_u128 den2 = (n * n) << (2 * tile_log2);

  feat[base + S_LOGFLUX] =
      log_rne(log2_exact(n) - 2 * tile_log2, F_LOG, &dbl[base + S_LOGFLUX]);
  feat[base + S_CX] = div_rne((hbd_s128)s->m10, den1, F_POS, &dbl[base + S_CX]);
  feat[base + S_CY] = div_rne((hbd_s128)s->m01, den1, F_POS, &dbl[base + S_CY]);
  feat[base + S_VARX] = div_rne(mu20, den2, F_VAR, &dbl[base + S_VARX]);
  feat[base + S_VARY] = div_rne(mu02, den2, F_VAR, &dbl[base + S_VARY]);
  feat[base + S_COV] = div_rne(mu11, den2, F_VAR, &dbl[base + S_COV]);
  if (mu20 + mu02 == 0) {
    feat[base + S_ELONG] = 0;
    dbl[base + S_ELONG] = 0.0;
    *flags |= 1u << (base + S_ELONG);
  } else {
    feat[base + S_ELONG] =
        div_rne(mu20 - mu02, (hbd_u128)(mu20 + mu02), F_RATIO, &dbl[base + S_ELONG]);
  }
}

static void set_default(int32_t *feat, double *dbl, uint32_t *flags, int slot, int32_t value) {
  feat[slot] = value;
  dbl[slot] = value;
  *flags |= 1u << slot;
}

/* ALL FEATURES OF ONE TILE */
void hbd_ref_features(const hbd_ref_moments_t *m, const hbd_ref_hist_t *h, int tile_log2,
                      int32_t feat[32], uint32_t *flags, double dbl[32]) {
  hbd_u128 na = m->all.m00;
  hbd_u128 nb = m->bright.m00;
  int count = h ? h->count : 0;
  const hbd_ref_hist_entry_t *prev = count ? &h->e[0] : NULL;
  int prev_ok = prev && !prev->empty;
  uint64_t min = 0;
  int have_min = 0;

  memset(feat, 0, 32 * sizeof(feat[0]));
  memset(dbl, 0, 32 * sizeof(dbl[0]));
  *flags = 0;

  set_features(&m->all, tile_log2, feat, dbl, flags, 0);
  set_features(&m->bright, tile_log2, feat, dbl, flags, S_BRIGHT);

  /* Areas are exact shifts because T^2 divides 2^22 for T up to 2048 */
  feat[S_AREA_B] = clamp24((hbd_s128)m->nbright << (F_RATIO - 2 * tile_log2));
  feat[S_AREA_SAT] = clamp24((hbd_s128)m->nsat << (F_RATIO - 2 * tile_log2));
  feat[S_PEAK] = (int32_t)m->peak;
  dbl[S_AREA_B] = feat[S_AREA_B];
  dbl[S_AREA_SAT] = feat[S_AREA_SAT];
  dbl[S_PEAK] = feat[S_PEAK];

  if (nb == 0)
    set_default(feat, dbl, flags, S_FRAC_B, FEAT_MIN);
  else
    feat[S_FRAC_B] = log_rne(log2_exact(nb) - log2_exact(na), F_LOG, &dbl[S_FRAC_B]);

  /* TEMPORAL FEATURES */
  if (na == 0 || !prev_ok) {
    set_default(feat, dbl, flags, S_DLOGFLUX, 0);
  } else {
    feat[S_DLOGFLUX] =
        log_rne(log2_exact(na) - log2_exact(prev->m00), F_DLOG, &dbl[S_DLOGFLUX]);
  }

  for (int i = 0; i < count; i++) {
    if (h->e[i].empty) continue;
    if (!have_min || h->e[i].m00 < min) min = h->e[i].m00;
    have_min = 1;
  }
  if (na == 0 || !have_min)
    set_default(feat, dbl, flags, S_DLOGMIN, 0);
  else
    feat[S_DLOGMIN] = log_rne(log2_exact(na) - log2_exact(min), F_DLOG, &dbl[S_DLOGMIN]);

  if (!prev) {
    set_default(feat, dbl, flags, S_DPEAK, 0);
  } else {
    feat[S_DPEAK] = clamp24((hbd_s128)m->peak - (hbd_s128)prev->peak);
    dbl[S_DPEAK] = feat[S_DPEAK];
  }

  if (na == 0 || !prev_ok) {
    set_default(feat, dbl, flags, S_DCX, 0);
    set_default(feat, dbl, flags, S_DCY, 0);
  } else {
    hbd_u128 np = prev->m00;
    hbd_u128 den = (na * np) << tile_log2;
    hbd_s128 nx = (hbd_s128)(m->all.m10 * np) - (hbd_s128)((hbd_u128)prev->m10 * na);
    hbd_s128 ny = (hbd_s128)(m->all.m01 * np) - (hbd_s128)((hbd_u128)prev->m01 * na);

    feat[S_DCX] = div_rne(nx, den, F_POS, &dbl[S_DCX]);
    feat[S_DCY] = div_rne(ny, den, F_POS, &dbl[S_DCY]);
  }

  if (nb == 0) {
    set_default(feat, dbl, flags, S_OFFX_B, 0);
    set_default(feat, dbl, flags, S_OFFY_B, 0);
  } else {
    hbd_u128 den = (na * nb) << tile_log2;
    hbd_s128 nx = (hbd_s128)(m->bright.m10 * na) - (hbd_s128)(m->all.m10 * nb);
    hbd_s128 ny = (hbd_s128)(m->bright.m01 * na) - (hbd_s128)(m->all.m01 * nb);

    feat[S_OFFX_B] = div_rne(nx, den, F_POS, &dbl[S_OFFX_B]);
    feat[S_OFFY_B] = div_rne(ny, den, F_POS, &dbl[S_OFFY_B]);
  }
}

/* HISTORY */
void hbd_ref_hist_push(hbd_ref_hist_t *h, const hbd_ref_moments_t *m) {
  int keep = h->count < HBD_REF_HIST ? h->count : HBD_REF_HIST - 1;

  memmove(&h->e[1], &h->e[0], (size_t)keep * sizeof(h->e[0]));
  h->e[0].m00 = (uint64_t)m->all.m00;
  h->e[0].m10 = (uint64_t)m->all.m10;
  h->e[0].m01 = (uint64_t)m->all.m01;
  h->e[0].peak = m->peak;
  h->e[0].empty = (m->all.m00 == 0);
  h->count = keep + 1;
}
