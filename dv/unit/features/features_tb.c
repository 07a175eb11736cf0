#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hbd_ref.h"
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
  KINDS
};

typedef struct {
  int tile;
  int32_t feat[FEATURES];
  uint32_t flags;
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

  if (q_count == QUEUE_MAX) {
    printf("failure: expected-tile queue overflow\n");
    checks_failed++;
    return;
  }
  e = &queue[(q_head + q_count) % QUEUE_MAX];
  q_count++;
  e->tile = tile;
  e->m = last_m;
  hbd_ref_features(&last_m, frame_flagged ? NULL : &hist[tile], frame_tlog2, e->feat, &e->flags,
                   e->dbl);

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
    if (is_log_slot(s) && !flagged) {
      int32_t d = got[s] - e->feat[s];
      log_features++;
      if (d == 0) log_exact++;
      else if (d == 1 || d == -1) log_off1++;
      else ok = 0;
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
