#include "hbd_ref_int.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* QUEUES */
static void *grow(void *p, size_t *cap, size_t need, size_t size) {
  if (need <= *cap) return p;
  *cap = *cap ? 2 * *cap : 64;
  while (*cap < need) *cap *= 2;
  p = realloc(p, *cap * size);
  if (!p) abort();
  return p;
}

static void push_decision(hbd_ref_t *r, const hbd_ref_decision_t *d, int inj_id) {
  size_t cap = r->dec_cap;
  size_t end = r->dec_head + r->dec_count;

  if (r->dec_head > 0 && end == r->dec_cap) {
    memmove(r->dec, r->dec + r->dec_head, r->dec_count * sizeof(*d));
    memmove(r->dec_inj, r->dec_inj + r->dec_head, r->dec_count * sizeof(int));
    r->dec_head = 0;
    end = r->dec_count;
  }
  r->dec = (hbd_ref_decision_t *)grow(r->dec, &r->dec_cap, end + 1, sizeof(*d));
  r->dec_inj = (int *)grow(r->dec_inj, &cap, end + 1, sizeof(int));
  r->dec[end] = *d;
  r->dec_inj[end] = inj_id;
  r->dec_count++;
}

static void push_trigger(hbd_ref_t *r, uint64_t set, uint32_t width) {
  size_t cap = r->trig_cap;
  size_t end = r->trig_head + r->trig_count;

  r->trig_set = (uint64_t *)grow(r->trig_set, &r->trig_cap, end + 1, sizeof(uint64_t));
  r->trig_width = (uint32_t *)grow(r->trig_width, &cap, end + 1, sizeof(uint32_t));
  r->trig_set[end] = set;
  r->trig_width[end] = width;
  r->trig_count++;
}

static void push_disagree(hbd_ref_t *r, const hbd_ref_disagree_t *d) {
  r->dis = (hbd_ref_disagree_t *)grow(r->dis, &r->dis_cap, r->dis_count + 1, sizeof(*d));
  r->dis[r->dis_count++] = *d;
  r->stats.disagreements++;
}

int hbd_ref_pop_decision(hbd_ref_t *r, hbd_ref_decision_t *d) {
  if (!r->dec_count) return 0;
  *d = r->dec[r->dec_head++];
  r->dec_count--;
  return 1;
}

int hbd_ref_pop_trigger(hbd_ref_t *r, uint64_t *set, uint32_t *width) {
  if (!r->trig_count) return 0;
  *set = r->trig_set[r->trig_head];
  *width = r->trig_width[r->trig_head];
  r->trig_head++;
  r->trig_count--;
  return 1;
}

void ref_mask_inj_decisions(hbd_ref_t *r, int inj_id) {
  for (size_t i = r->dec_head; i < r->dec_head + r->dec_count; i++)
    if (r->dec_inj[i] == inj_id) r->dec[i].uncertain |= U_FRAME;
}

/* TILE SCORING */
/* Each evaluation that meets a stored fault is an ECC event between the
   tile's first possible read and the latest time it is scored. */
static void ecc_check(hbd_ref_t *r, const ctx_t *c, bank_t *b, tile_t *t, uint64_t lo,
                      uint64_t hi) {
  const hbd_ref_ens_t *e = &b->ens;
  int uncorr_trees = 0;

  for (int f = 0; f < b->faults; f++) {
    size_t q = b->fault[f].word / (size_t)e->trees;
    int tree = (int)(b->fault[f].word % (size_t)e->trees);
    int level = 0;
    int node, leaf;

    while (((size_t)2 << level) - 1 <= q) level++;
    node = (int)(q - (((size_t)1 << level) - 1));
    leaf = hbd_ref_ens_leaf(e, tree, t->feat);
    if ((leaf >> (e->depth - level)) != node) continue;
    if (b->fault[f].bits >= 2) {
      uncorr_trees++;
      ref_lane_event(r, K_ECC_UNCORR, -1, c->inj_id, lo, hi);
    } else {
      ref_lane_event(r, K_ECC_CORR, b->fault[f].id, c->inj_id, lo, hi);
    }
  }
  if (uncorr_trees) {
    t->derr = 1;
    t->uncertain |= U_SCORE | U_HIT;
    b->corrupt = 1;
  }
}

/* With no model the lanes still run, but their scores are not defined. The
   model assumes they report no ECC events. */
void ref_score_tile(hbd_ref_t *r, const ctx_t *c, tile_t *t, int tile_index, uint64_t lo,
                    uint64_t hi) {
  bank_t *b = &r->bank[c->bank];
  const hbd_ref_ens_t *e = &b->ens;

  r->hold_cycles += (uint64_t)(r->depth + 1) * (uint64_t)(r->trees / r->lanes + 2);

  memset(t->score, 0, sizeof(t->score));
  t->derr = 0;
  t->uncertain = 0;
  if (!c->bank_valid || !b->has_model) {
    t->uncertain = U_SCORE | U_HIT;
    t->cls = 0;
    t->margin = 0;
    t->hit = 0;
    return;
  }

  hbd_ref_ens_score(e, t->feat, t->score);
  ecc_check(r, c, b, t, lo, hi);
  t->cls = hbd_ref_tile_winner(t->score, c->thr, c->classes, &t->margin);
  t->hit = t->margin >= 0;

  if (t->has_dbl) {
    int64_t sd[4];

    hbd_ref_ens_score_dbl(e, t->dbl, sd, NULL);
    t->cls_dbl = hbd_ref_tile_winner(sd, c->thr, c->classes, &t->margin_dbl);
    t->hit_dbl = t->margin_dbl >= 0;
    t->diverge = hbd_ref_ens_diverge(e, t->feat, t->dbl);
    if (!t->uncertain) {
      r->stats.tiles++;
      if (t->cls == t->cls_dbl && t->hit == t->hit_dbl) {
        r->stats.tiles_agree++;
      } else {
        hbd_ref_disagree_t d = {c->frame, tile_index, t->cls, t->cls_dbl, t->hit, t->hit_dbl,
                                t->diverge};
        push_disagree(r, &d);
      }
    }
  }
}

/* FRAME DECISION */
void ref_decide(hbd_ref_t *r, const ctx_t *c, tile_t *tiles, uint64_t e0) {
  hbd_ref_decision_t d;
  int win = 0;
  int uncertain = 0, derr = 0;
  uint32_t nmask = (c->n >= 16) ? 0xFFFFu : ((1u << c->n) - 1u);

  memset(&d, 0, sizeof(d));
  for (int i = 0; i < c->tiles; i++) {
    uncertain |= tiles[i].uncertain;
    derr |= tiles[i].derr;
    if (tiles[i].margin > tiles[win].margin) win = i;
  }

  d.frame = c->frame;
  d.injected = c->injected;
  d.derr = derr;
  d.no_model = !c->bank_valid;
  d.valid = c->bank_valid && !derr && !r->bank[c->bank].corrupt;
  if (c->bank_valid && ref_corrupt_open(r, c->bank))
    ref_warn(r, "frame %u decided while a scrub find may be marking bank %d corrupt", c->frame,
             c->bank);
  d.hist_reset = c->hist_reset;
  d.clr_persist = c->clr_persist;
  d.tile = win;
  d.cls = tiles[win].cls;
  d.margin = tiles[win].margin;
  memcpy(d.score, tiles[win].score, sizeof(d.score));
  /* An invalid frame still reports its raw hit in the record; only the
     persistence entry and the trigger are forced to a miss. */
  d.hit = d.margin >= 0;
  d.tiles = c->tiles;
  d.e0 = e0;
  d.uncertain = (uint32_t)uncertain;
  if (!c->ts_known) d.uncertain |= U_TS;
  ref_release_bank(r, c);

  /* PERSISTENCE */
  if (c->clr_persist) r->phist = 0;
  r->phist = ((r->phist << 1) | (uint32_t)(d.hit && d.valid)) & 0xFFFFu;
  d.phist = r->phist & nmask;
  d.trigger = d.hit && d.valid && __builtin_popcount(d.phist) >= c->k;

  ref_count(r, K_DECIDED);
  ref_irq(r, HBD_IRQ_DECISION);
  if (d.trigger && !c->injected) {
    ref_event(r, e0 + r->latency + 1, K_TRIGGERS, HBD_IRQ_TRIGGER);
    push_trigger(r, e0 + r->latency, (uint32_t)c->twidth);
  }
  push_decision(r, &d, c->inj_id);

  /* DOUBLE ENSEMBLE ON THE FRAME */
  if (!uncertain && tiles[0].has_dbl) {
    int wd = 0;
    double dist = INFINITY;

    for (int i = 0; i < c->tiles; i++) {
      if (tiles[i].margin_dbl > tiles[wd].margin_dbl) wd = i;
      if (tiles[i].diverge < dist) dist = tiles[i].diverge;
    }
    r->stats.frames++;
    if (wd == win && tiles[wd].cls_dbl == d.cls && tiles[wd].hit_dbl == d.hit) {
      r->stats.frames_agree++;
    } else {
      hbd_ref_disagree_t g = {c->frame, -1, d.cls, tiles[wd].cls_dbl, d.hit,
                              tiles[wd].hit_dbl, dist};
      push_disagree(r, &g);
    }
  }

  if (c->rmode >= 1 || d.trigger)
    ref_frame_record(r, c, tiles, win, &d,
                     c->injected ? r->now : e0 + (r->rec_delay ? r->rec_delay : r->latency));
}

/* STATISTICS */
void hbd_ref_get_stats(const hbd_ref_t *r, hbd_ref_stats_t *s) { *s = r->stats; }

int hbd_ref_get_disagree(const hbd_ref_t *r, uint64_t i, hbd_ref_disagree_t *d) {
  if (i >= r->dis_count) return 0;
  *d = r->dis[i];
  return 1;
}

void hbd_ref_stats_add_features(hbd_ref_t *r, const int32_t feat[32], uint32_t flags,
                                const double dbl[32]) {
  for (int i = 0; i < 25; i++) {
    double err;

    if (flags & (1u << i)) continue;
    r->stats.features++;
    if ((double)feat[i] == rint(dbl[i])) r->stats.rounded++;
    err = fabs((double)feat[i] - dbl[i]);
    if (err > r->stats.max_err_lsb) {
      r->stats.max_err_lsb = err;
      r->stats.max_err_slot = i;
    }
  }
}
