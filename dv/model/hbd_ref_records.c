#include "hbd_ref_int.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define REC_TILE  1u
#define REC_FRAME 2u

static const int log_slot[5] = {0, 7, 17, 18, 19};

/* QUEUES */
static void q_push(recq_t *q, rec_t *e) {
  e->next = NULL;
  if (q->tail)
    q->tail->next = e;
  else
    q->head = e;
  q->tail = e;
  q->count++;
}

static rec_t *q_pop(recq_t *q) {
  rec_t *e = q->head;

  if (!e) return NULL;
  q->head = e->next;
  if (!q->head) q->tail = NULL;
  q->count--;
  return e;
}

static void q_free(recq_t *q) {
  rec_t *e;
  while ((e = q_pop(q)) != NULL) free(e);
}

void ref_free_records(hbd_ref_t *r) {
  q_free(&r->pending);
  q_free(&r->buffer);
}

int hbd_ref_rec_pending(const hbd_ref_t *r) { return r->inflight + r->pending.count; }

/* The block can make a tile record before the model's making edge, so a
   tile record still pending may already be in the block's buffer. */
int ref_tile_record_pending(const hbd_ref_t *r) {
  for (const rec_t *e = r->pending.head; e; e = e->next)
    if ((e->w[0] & 0xFFu) == REC_TILE) return 1;
  return 0;
}

/* RECORD ASSEMBLY */
static rec_t *rec_new(hbd_ref_t *r, const ctx_t *c, uint64_t make) {
  rec_t *e = (rec_t *)calloc(1, sizeof(*e));

  if (!e) abort();
  for (int i = 0; i < 64; i++) e->m[i] = 0xFFFFFFFFu;
  e->w[1] = c->frame;
  e->w[2] = (uint32_t)c->ts;
  e->w[3] = (uint32_t)(c->ts >> 32);
  if (!c->ts_known) e->m[2] = e->m[3] = 0;
  e->w[4] = c->bank_valid ? c->model_id : 0;
  e->w[5] = (uint32_t)c->tiles | (uint32_t)c->bank << 8;
  if (!c->bank_valid) e->m[5] &= ~(1u << 8);
  e->injected = c->injected;
  e->inj_id = c->inj_id;
  if (make < r->last_make) make = r->last_make;
  e->make = make;
  r->last_make = make;
  return e;
}

static uint32_t flags_common(const ctx_t *c) {
  return (uint32_t)c->injected << 0 | (uint32_t)c->hist_reset << 4 |
         (uint32_t)c->clr_persist << 5 | (uint32_t)(!c->bank_valid) << 7;
}

static void rec_body(rec_t *e, const tile_t *t, int uncertain) {
  for (int c = 0; c < 4; c++) e->w[8 + c] = (uint32_t)(int32_t)t->score[c];
  for (int i = 0; i < 32; i++) e->w[16 + i] = (uint32_t)t->feat[i];
  e->w[6] = t->fflags;
  memcpy(e->dbl, t->dbl, sizeof(e->dbl));
  e->fflags = t->fflags;
  if (uncertain & U_SCORE)
    for (int c = 0; c < 4; c++) e->m[8 + c] = 0;
}

void ref_tile_record(hbd_ref_t *r, const ctx_t *c, const tile_t *t, int tile_index,
                     uint64_t make) {
  rec_t *e = rec_new(r, c, make);
  uint32_t flags = flags_common(c) | (uint32_t)(t->derr || !c->bank_valid) << 1 |
                   (uint32_t)t->hit << 2 | (uint32_t)t->derr << 6;

  e->w[0] = REC_TILE | flags << 8 | (uint32_t)tile_index << 16 | (uint32_t)t->cls << 24;
  if (t->uncertain & U_SCORE) e->m[0] &= ~(3u << 24);
  if (t->uncertain & U_HIT) e->m[0] &= ~(1u << 10);
  rec_body(e, t, t->uncertain);
  e->w[7] = 0;
  e->has_dbl = t->has_dbl;
  e->count_stats = t->has_dbl;
  q_push(&r->pending, e);
}

void ref_frame_record(hbd_ref_t *r, const ctx_t *c, const tile_t *t, int win,
                      const hbd_ref_decision_t *d, uint64_t make) {
  rec_t *e = rec_new(r, c, make);
  uint32_t flags = flags_common(c) | (uint32_t)(!d->valid) << 1 | (uint32_t)d->hit << 2 |
                   (uint32_t)d->trigger << 3 | (uint32_t)d->derr << 6;
  uint32_t nmask = (c->n >= 16) ? 0xFFFFu : ((1u << c->n) - 1u);

  e->w[0] = REC_FRAME | flags << 8 | (uint32_t)win << 16 | (uint32_t)d->cls << 24;
  rec_body(e, &t[win], d->uncertain);
  e->w[7] = d->phist & nmask;
  if (d->uncertain & U_SCORE) {
    e->m[0] &= ~(0x3Fu << 16 | 3u << 24);
    e->m[6] = 0;
    for (int i = 16; i < 48; i++) e->m[i] = 0;
  }
  if (d->uncertain & U_HIT) e->m[0] &= ~(1u << 10);
  /* features of a frame record repeat a tile record in mode 2 */
  e->has_dbl = t[win].has_dbl && !(d->uncertain & U_SCORE);
  e->count_stats = e->has_dbl && c->rmode != 2;
  q_push(&r->pending, e);
}

void ref_mask_inj_frames(hbd_ref_t *r, int inj_id) {
  for (rec_t *e = r->pending.head; e; e = e->next)
    if (e->inj_id == inj_id) e->m[1] = 0;
  for (rec_t *e = r->buffer.head; e; e = e->next)
    if (e->inj_id == inj_id) e->m[1] = 0;
  ref_mask_inj_decisions(r, inj_id);
}

/* RING */
/* RING_RD is used as written, never reduced modulo RING_SIZE, so a value
   at or above RING_SIZE counts RING_RD - RING_WR - 1 free slots. */
static int ring_free(const hbd_ref_t *r) {
  int free_slots = (int)r->ring_rd - (int)r->ring_wr - 1;

  if (r->ring_size == 0) return -1;
  if (r->ring_rd <= r->ring_wr) free_slots += (int)r->ring_size;
  return free_slots - r->inflight;
}

/* An injected record counts in its injection's window, because the block
   makes it at a time no port fixes. */
static void commit(hbd_ref_t *r, rec_t *e) {
  window_t *saved = r->capture;

  if (e->injected) r->capture = ref_window_of(r, e->inj_id);
  ref_count(r, K_REC_MADE);
  if ((!e->injected && r->inflight >= HBD_REF_REC_BUF) || ring_free(r) <= 0) {
    ref_count(r, K_REC_OVERFLOW);
    ref_irq(r, HBD_IRQ_REC_OVF);
    free(e);
  } else {
    r->inflight++;
    q_push(&r->buffer, e);
  }
  r->capture = saved;
}

void ref_flush_records(hbd_ref_t *r, uint64_t cycle) {
  while (r->pending.head && r->pending.head->make <= cycle) commit(r, q_pop(&r->pending));
}

/* A log2 feature may be 1 LSB off when its exact value lies within the log2
   unit's error of a rounding tie. */
static int log_near_tie(double v) {
  double frac = v - floor(v);
  return fabs(frac - 0.5) < ldexp(1.0, -11);
}

static int is_log_slot(int s) {
  for (int i = 0; i < 5; i++)
    if (log_slot[i] == s) return 1;
  return 0;
}

int hbd_ref_rec_write(hbd_ref_t *r, int okay, uint32_t slot, const uint8_t *got,
                      uint8_t exp[256], uint8_t mask[256], char *msg, size_t msg_len) {
  rec_t *e;
  int match = 1;
  char why[160] = "";

  while (!r->buffer.head && r->pending.head) commit(r, q_pop(&r->pending));
  e = q_pop(&r->buffer);
  if (!e) {
    if (msg) snprintf(msg, msg_len, "record written but none expected");
    return -1;
  }

  for (int i = 0; i < 64; i++)
    for (int b = 0; b < 4; b++) {
      exp[4 * i + b] = (uint8_t)(e->w[i] >> (8 * b));
      mask[4 * i + b] = (uint8_t)(e->m[i] >> (8 * b));
    }

  if (r->ring_size && slot != r->ring_wr) {
    match = 0;
    snprintf(why, sizeof(why), "slot %u, expected %u", slot, r->ring_wr);
  }
  if (got) {
    int32_t feat[32];

    for (int i = 0; i < 64 && match; i++) {
      uint32_t g = (uint32_t)got[4 * i] | (uint32_t)got[4 * i + 1] << 8 |
                   (uint32_t)got[4 * i + 2] << 16 | (uint32_t)got[4 * i + 3] << 24;
      int slot_f = i - 16;

      if (((g ^ e->w[i]) & e->m[i]) == 0) continue;
      if (slot_f >= 0 && slot_f < 32 && e->m[i] == 0xFFFFFFFFu && is_log_slot(slot_f) &&
          !(e->fflags & (1u << slot_f)) && e->has_dbl && log_near_tie(e->dbl[slot_f]) &&
          ((int64_t)(int32_t)g - (int32_t)e->w[i] == 1 ||
           (int64_t)(int32_t)g - (int32_t)e->w[i] == -1))
        continue;
      match = 0;
      snprintf(why, sizeof(why), "word %d is 0x%08x, expected 0x%08x under mask 0x%08x", i, g,
               e->w[i], e->m[i]);
    }

    if (e->count_stats) {
      for (int i = 0; i < 32; i++)
        feat[i] = (int32_t)((uint32_t)got[64 + 4 * i] | (uint32_t)got[65 + 4 * i] << 8 |
                            (uint32_t)got[66 + 4 * i] << 16 | (uint32_t)got[67 + 4 * i] << 24);
      for (int i = 0; i < 25; i++) {
        double err;

        if (e->fflags & (1u << i)) continue;
        r->stats.features++;
        if ((uint32_t)feat[i] == e->w[16 + i]) r->stats.rounded++;
        err = fabs((double)feat[i] - e->dbl[i]);
        if (err > r->stats.max_err_lsb) {
          r->stats.max_err_lsb = err;
          r->stats.max_err_slot = i;
        }
      }
    }
  }

  if (okay) {
    if (r->ring_size) r->ring_wr = (r->ring_wr + 1) % r->ring_size;
    ref_count(r, K_REC_WRITTEN);
    ref_irq(r, HBD_IRQ_REC_DONE);
  } else {
    ref_count(r, K_REC_FAILED);
    ref_irq(r, HBD_IRQ_REC_ERR);
  }
  r->inflight--;
  free(e);
  if (msg) snprintf(msg, msg_len, "%s", match ? "ok" : why);
  return match;
}
