#include "hbd_ref_int.h"

#include <stdlib.h>
#include <string.h>

/* Cycles added to every latest find: the first read after a change of
   SCRUB_INT, the read-to-report pipeline and one cycle per rewrite. */
#define SCRUB_SLACK 64u

#define NEVER UINT64_MAX

/* BOOKKEEPING */
static void *grow(void *p, size_t *cap, size_t need, size_t size) {
  if (need <= *cap) return p;
  *cap = *cap ? 2 * *cap : 16;
  while (*cap < need) *cap *= 2;
  p = realloc(p, *cap * size);
  if (!p) abort();
  return p;
}

static uint64_t bank_words(const hbd_ref_t *r) {
  return (uint64_t)r->trees * (((uint64_t)2 << r->depth) - 1u);
}

int ref_scrubbed(const bank_t *b) {
  return b->state == BANK_READY_S || b->state == BANK_LIVE_S || b->state == BANK_RETIRING_S;
}

int ref_fault_new(hbd_ref_t *r, int bank, int bits) {
  sfault_t *f;

  r->sf = (sfault_t *)grow(r->sf, &r->sf_cap, r->sf_count + 1, sizeof(*r->sf));
  f = &r->sf[r->sf_count];
  memset(f, 0, sizeof(*f));
  f->bank = bank;
  f->bits = bits;
  f->alive = 1;
  f->first_open = NEVER;
  f->fixed_by = NEVER;
  return (int)r->sf_count++;
}

void ref_lane_event(hbd_ref_t *r, int counter, int fault, int inj_id, uint64_t lo, uint64_t hi) {
  lane_event_t *e;

  r->lev = (lane_event_t *)grow(r->lev, &r->lev_cap, r->lev_count + 1, sizeof(*r->lev));
  e = &r->lev[r->lev_count++];
  e->counter = counter;
  e->fault = fault;
  e->inj_id = inj_id;
  e->lo = lo;
  e->hi = hi;
}

void ref_lane_inject_end(hbd_ref_t *r, int inj_id, uint64_t cycle) {
  for (size_t i = 0; i < r->lev_count; i++)
    if (r->lev[i].inj_id == inj_id && r->lev[i].hi == NEVER) r->lev[i].hi = cycle;
}

void ref_free_scrub(hbd_ref_t *r) {
  free(r->sf);
  free(r->lev);
  r->sf = NULL;
  r->lev = NULL;
  r->sf_count = r->sf_cap = r->lev_count = r->lev_cap = 0;
}

/* FIND WINDOWS */
/* Every word of a scrubbed bank is read within 2 W reads from any point of
   the walk, whether or not the other bank joins or leaves it. Each read a
   tree evaluation or a loader write holds back delays the walk by a cycle. */
static uint64_t seg_due_reads(const hbd_ref_t *r, const sfault_t *f, uint64_t reads) {
  return f->seg_start + reads * f->seg_int + f->seg_extra + SCRUB_SLACK +
         (r->hold_cycles - f->seg_hold);
}

static uint64_t seg_due(const hbd_ref_t *r, const sfault_t *f) {
  if (f->found_at) return f->found_at - 1;
  return seg_due_reads(r, f, f->seg_tight ? f->seg_reads + 1u : 2u * bank_words(r));
}

/* Finds of one fault up to cycle t, closed segments plus the open one. The
   same word is read again no sooner than W reads later. */
static void finds(const hbd_ref_t *r, const sfault_t *f, uint64_t t, uint32_t *lo, uint32_t *hi) {
  uint64_t l = f->finds_lo, h = f->finds_hi;

  if (f->found_at && f->seg_on) {
    l += t >= f->found_at;
    h += t >= f->found_at;
  } else if (f->seg_on && t >= f->seg_early) {
    uint64_t due = seg_due(r, f);
    uint64_t pass_min = bank_words(r) * f->seg_int;
    uint64_t pass_max = seg_due_reads(r, f, 2u * bank_words(r)) - f->seg_start;

    h += 1u + (t - f->seg_early) / pass_min;
    if (t > due) l += 1u + (t - due) / pass_max;
  }
  if (f->bits < 2 || f->ready_seg || f->resolved == 2) {
    if (l > 1) l = 1;
    if (h > 1) h = 1;
  }
  *lo = (uint32_t)l;
  *hi = (uint32_t)h;
}

static void seg_close(hbd_ref_t *r, sfault_t *f, uint64_t t) {
  uint32_t lo, hi;

  if (!f->seg_on) return;
  finds(r, f, t, &lo, &hi);
  f->finds_lo = lo;
  f->finds_hi = hi;
  f->seg_on = 0;
  if (f->bits >= 2 && !f->resolved && hi > 0 && !f->found_at) {
    r->bank[f->bank].corrupt_maybe = 1;
    if (f->ready_seg) r->lost_maybe++;
  }
}

/* With the walk's place known, the fault's word is the read after the first
   reads ones. reads is negative otherwise. */
static void seg_open(hbd_ref_t *r, sfault_t *f, uint64_t t, uint32_t extra, int64_t reads) {
  f->seg_on = 1;
  f->seg_int = r->scrub_int;
  f->seg_start = t;
  f->seg_hold = r->hold_cycles;
  f->seg_extra = extra;
  f->ready_seg = r->bank[f->bank].state == BANK_READY_S;
  f->seg_tight = reads >= 0;
  f->seg_reads = reads >= 0 ? (uint64_t)reads : 0;
  f->seg_early = t + f->seg_reads * f->seg_int;
  if (f->seg_early < f->first_open) f->first_open = f->seg_early;
}

/* A bank that joins the walk delays it and one that leaves can move it on,
   so a known start no longer holds. */
static void seg_loosen(hbd_ref_t *r, sfault_t *f) {
  f->seg_tight = 0;
  if (f->seg_early > r->now) f->seg_early = r->now;
  if (f->first_open > r->now) f->first_open = r->now;
}

/* The bank's stored faults go with a load or an emptied bank. */
void ref_drop_faults(hbd_ref_t *r, int bank) {
  bank_t *b = &r->bank[bank];

  for (int i = 0; i < b->faults; i++) {
    sfault_t *f = &r->sf[b->fault[i].id];
    seg_close(r, f, r->now);
    f->alive = 0;
  }
  b->faults = 0;
}

/* Opens and closes the exposure of every stored fault after a change of
   SCRUB_INT or of a bank state. */
void ref_scrub_track(hbd_ref_t *r) {
  int set = ref_scrubbed(&r->bank[0]) | ref_scrubbed(&r->bank[1]) << 1;
  int start = -1;

  /* Until its first read the walk waits at word 0 of a scrubbed bank, and it
     reads that word first once SCRUB_INT is set. */
  if (!r->walk_unknown && !(set >> r->walk_bank & 1) && (set >> (1 - r->walk_bank) & 1))
    r->walk_bank = 1 - r->walk_bank;
  if (r->scrub_int && !r->scrub_was_on && !r->walk_unknown && (set >> r->walk_bank & 1))
    start = r->walk_bank;
  if (r->scrub_int && set) r->walk_unknown = 1;

  for (int bank = 0; bank < 2; bank++) {
    bank_t *b = &r->bank[bank];
    int exposed = r->scrub_int != 0 && ref_scrubbed(b);

    for (int i = 0; i < b->faults; i++) {
      sfault_t *f = &r->sf[b->fault[i].id];
      uint32_t old = f->seg_int;
      int64_t reads = -1;

      if (f->seg_on && set != r->scrubbed_set) seg_loosen(r, f);
      if (start >= 0)
        reads = (int64_t)b->fault[i].word + (bank == start ? 0 : (int64_t)bank_words(r));

      if (f->seg_on && (!exposed || f->seg_int != r->scrub_int)) {
        if (!r->scrub_int && f->bits >= 2 && f->ready_seg && !f->resolved)
          ref_warn(r, "scrubber stopped before a READY bank's uncorrectable word was certainly found");
        seg_close(r, f, r->now);
      }
      if (exposed && !f->seg_on) seg_open(r, f, r->now, old, reads);
    }
  }
  r->scrubbed_set = set;
  r->scrub_was_on = r->scrub_int != 0;
}

/* The first find of a fault is certain once its latest find has passed. */
static void resolve_one(hbd_ref_t *r, int bank, int index, uint64_t due) {
  bank_t *b = &r->bank[bank];
  sfault_t *f = &r->sf[b->fault[index].id];

  if (f->bits < 2) {
    seg_close(r, f, due + 1);
    f->finds_lo = f->finds_hi = 1;
    f->alive = 0;
    f->fixed_by = due;
    b->fault[index] = b->fault[--b->faults];
    return;
  }
  b->corrupt = 1;
  if (f->found_at ? b->state == BANK_READY_S : f->ready_seg) {
    seg_close(r, f, due + 1);
    f->finds_lo = f->finds_hi = 1;
    f->resolved = 2;
    r->lost++;
    b->state = BANK_EMPTY_S;
    hbd_ref_ens_release(&b->ens);
    b->has_model = 0;
    ref_drop_faults(r, bank);
    return;
  }
  f->resolved = 1;
}

void ref_scrub_resolve(hbd_ref_t *r, uint64_t cycle) {
  for (;;) {
    int best_bank = -1, best = -1;
    uint64_t best_due = NEVER;

    for (int bank = 0; bank < 2; bank++) {
      const bank_t *b = &r->bank[bank];
      for (int i = 0; i < b->faults; i++) {
        const sfault_t *f = &r->sf[b->fault[i].id];
        uint64_t due;
        if (!f->seg_on || f->resolved) continue;
        due = seg_due(r, f);
        if (due < cycle && due < best_due) {
          best_due = due;
          best_bank = bank;
          best = i;
        }
      }
    }
    if (best < 0) break;
    resolve_one(r, best_bank, best, best_due);
  }
  ref_scrub_track(r);
}

/* COUNTS */
/* Counts since reset up to cycle t: 0 corrections, 1 uncorrectable words,
   2 READY banks lost. A register read at edge t shows the state of cycle t
   or t - 1. */
void ref_ecc_count(const hbd_ref_t *r, int which, uint64_t t, uint32_t *lo, uint32_t *hi) {
  uint64_t l = 0, h = 0;

  if (which == 2) {
    l = r->lost;
    h = r->lost + r->lost_maybe;
    for (int bank = 0; bank < 2; bank++)
      if (ref_ready_loss_open(r, bank)) h++;
    *lo = (uint32_t)l;
    *hi = (uint32_t)h;
    return;
  }

  for (size_t i = 0; i < r->lev_count; i++) {
    const lane_event_t *e = &r->lev[i];
    int certain = 1, possible = 1;

    if (e->counter != (which ? K_ECC_UNCORR : K_ECC_CORR)) continue;
    if (e->fault >= 0) {
      const sfault_t *f = &r->sf[e->fault];
      certain = e->hi < f->first_open;
      possible = e->lo <= f->fixed_by;
    }
    if (certain && e->hi != NEVER && e->hi + 2 <= t) l++;
    if (possible && e->lo <= t) h++;
  }

  for (size_t i = 0; i < r->sf_count; i++) {
    const sfault_t *f = &r->sf[i];
    uint32_t fl, fh;
    if ((f->bits >= 2) != (which == 1)) continue;
    finds(r, f, t, &fl, &fh);
    l += fl;
    h += fh;
  }
  *lo = (uint32_t)l;
  *hi = (uint32_t)h;
}

int ref_ready_loss_open(const hbd_ref_t *r, int bank) {
  const bank_t *b = &r->bank[bank];

  for (int i = 0; i < b->faults; i++) {
    const sfault_t *f = &r->sf[b->fault[i].id];
    if (f->bits >= 2 && f->seg_on && f->ready_seg && !f->resolved && !f->found_at) return 1;
  }
  return 0;
}

int hbd_ref_scrub_found(hbd_ref_t *r, int bank, uint64_t cycle) {
  bank_t *b = &r->bank[bank];

  for (int i = 0; i < b->faults; i++) {
    sfault_t *f = &r->sf[b->fault[i].id];
    if (f->bits < 2 || !f->seg_on || f->resolved) continue;
    if (cycle < f->seg_early || cycle > seg_due(r, f) + 1) return -1;
    f->found_at = cycle;
    f->seg_early = cycle - 1;
    return 0;
  }
  return -1;
}

int ref_corrupt_open(const hbd_ref_t *r, int bank) {
  const bank_t *b = &r->bank[bank];

  if (b->corrupt_maybe && !b->corrupt) return 1;
  for (int i = 0; i < b->faults; i++) {
    const sfault_t *f = &r->sf[b->fault[i].id];
    if (f->bits >= 2 && f->seg_on && !f->resolved && !b->corrupt && !f->found_at) return 1;
  }
  return 0;
}

void ref_ecc_snapshot_cnt(hbd_ref_t *r) {
  for (int k = 0; k < 2; k++) ref_ecc_count(r, k, r->now, &r->ecc_clr_lo[k], &r->ecc_clr_hi[k]);
}

void ref_ecc_snapshot_irq(hbd_ref_t *r, uint32_t cleared) {
  static const int bit[3] = {HBD_IRQ_ECC_CORR, HBD_IRQ_ECC_UNCORR, HBD_IRQ_BANK_LOST};

  for (int k = 0; k < 3; k++)
    if (cleared & (1u << bit[k])) ref_ecc_count(r, k, r->now, &r->irq_clr_lo[k], &r->irq_clr_hi[k]);
}

/* An ECC status bit is set when its count has risen since the bit was last
   cleared: certainly when the lowest count now exceeds the highest then. */
void ref_ecc_irq(const hbd_ref_t *r, uint64_t t, uint32_t *value, uint32_t *mask) {
  static const int bit[3] = {HBD_IRQ_ECC_CORR, HBD_IRQ_ECC_UNCORR, HBD_IRQ_BANK_LOST};

  for (int k = 0; k < 3; k++) {
    uint32_t lo, hi, b = 1u << bit[k];

    ref_ecc_count(r, k, t, &lo, &hi);
    *value &= ~b;
    if (lo > r->irq_clr_hi[k]) {
      *value |= b;
    } else if (hi > r->irq_clr_lo[k]) {
      *mask &= ~b;
    }
  }
}

/* Cycle after which every first find of a stored fault is certain, 0 when
   none is open. */
uint64_t hbd_ref_scrub_settled(const hbd_ref_t *r) {
  uint64_t last = 0;

  for (int bank = 0; bank < 2; bank++) {
    const bank_t *b = &r->bank[bank];
    for (int i = 0; i < b->faults; i++) {
      const sfault_t *f = &r->sf[b->fault[i].id];
      if (f->seg_on && !f->resolved) {
        uint64_t due = seg_due(r, f) + 1;
        if (due > last) last = due;
      }
    }
  }
  return last;
}

int hbd_ref_reg_range(const hbd_ref_t *r, uint32_t addr, uint32_t *lo, uint32_t *hi) {
  uint32_t a = addr & 0xFFCu;
  uint32_t l, h;
  int k;

  if (a != 0x230 && a != 0x234) return 0;
  k = a == 0x234;
  ref_ecc_count(r, k, r->now, &l, &h);
  *lo = l > r->ecc_clr_hi[k] ? l - r->ecc_clr_hi[k] : 0;
  *hi = h - r->ecc_clr_lo[k];
  return 1;
}
