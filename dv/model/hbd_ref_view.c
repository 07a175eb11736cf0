#include "hbd_ref_int.h"

#include <string.h>

/* Edges past a pixel frame's trigger time at which its decision may still be
   counted. The specification bounds the decision by the trigger time only. */
#define DECISION_SLACK 4

/* Edges from a pixel beat during which what it changes at once may still be
   missing in the block. The specification fixes no such edge (IN_FRAME
   changes within a few cycles of the beat). */
#define BEAT_SLACK 4

static const uint32_t window_reg[WINDOW_REGS] = {
    HBD_REG_STATUS,           HBD_REG_LOAD_STATUS,        HBD_REG_INJ_STATUS,
    HBD_REG_MODEL_ID0,        HBD_REG_MODEL_ID1,          HBD_LIVE(HBD_REG_FRAME_W),
    HBD_LIVE(HBD_REG_FRAME_H), HBD_LIVE(HBD_REG_TILE_LOG2), HBD_LIVE(HBD_REG_GRID_X0),
    HBD_LIVE(HBD_REG_GRID_Y0), HBD_LIVE(HBD_REG_TILES_X),  HBD_LIVE(HBD_REG_TILES_Y),
    HBD_LIVE(HBD_REG_PEDESTAL), HBD_LIVE(HBD_REG_SAT_LEVEL), HBD_LIVE(HBD_REG_BRIGHT_THR),
    HBD_LIVE(HBD_REG_CLASS_THR0), HBD_LIVE(HBD_REG_CLASS_THR1), HBD_LIVE(HBD_REG_CLASS_THR2),
    HBD_LIVE(HBD_REG_CLASS_THR3), HBD_LIVE(HBD_REG_PERSIST), HBD_LIVE(HBD_REG_RECORD_MODE),
    HBD_LIVE(HBD_REG_TRIG_WIDTH)};

/* STATUS bits a HIST_CLR, LOAD or INJECT command changes */
#define CMD_STATUS_BITS                                                              \
  (HBD_BIT(HBD_STAT_HIST_PEND) | HBD_BIT(HBD_STAT_LOAD_BUSY) |                       \
   HBD_BIT(HBD_STAT_INJ_ACTIVE) | 7u << HBD_STAT_BANK0_LSB | 7u << HBD_STAT_BANK1_LSB)
#define CMD_IRQ_BITS (HBD_BIT(HBD_IRQ_LOAD_ERR) | HBD_BIT(HBD_IRQ_INJ_ERR))

static void window_regs(const hbd_ref_t *r, uint32_t v[WINDOW_REGS]) {
  for (int i = 0; i < WINDOW_REGS; i++) {
    uint32_t m;
    hbd_ref_reg_expect(r, window_reg[i], &v[i], &m);
  }
}

/* WINDOWS */
void ref_window_begin(hbd_ref_t *r, int which, uint64_t cycle, uint32_t pre[WINDOW_REGS]) {
  window_t *w = &r->win[which];

  if (!w->open || cycle > w->until) {
    memset(w, 0, sizeof(*w));
    w->open = 1;
  }
  w->until = UINT64_MAX;
  window_regs(r, pre);
  w->outer = r->capture;
  r->capture = w;
}

void ref_window_end(hbd_ref_t *r, int which, const uint32_t pre[WINDOW_REGS], uint64_t until) {
  window_t *w = &r->win[which];
  uint32_t post[WINDOW_REGS];

  window_regs(r, post);
  for (int i = 0; i < WINDOW_REGS; i++) w->diff[i] |= pre[i] ^ post[i];
  w->until = until;
  if (which == WIN_INJECT) {
    w->records = 1;
    w->inj_id = r->inj_id;
  }
  r->capture = w->outer;
}

void ref_window_close(hbd_ref_t *r, int which) { r->win[which].open = 0; }

void ref_window_cleared(hbd_ref_t *r) {
  for (int i = 0; i < WINDOWS; i++)
    if (r->win[i].open) r->win[i].cleared = 1;
}

/* Window of an injection whose records are still being made, or NULL */
window_t *ref_window_of(hbd_ref_t *r, int inj_id) {
  window_t *w = &r->win[WIN_INJECT];
  return w->open && w->inj_id == inj_id ? w : NULL;
}

/* Called at a CTRL write that holds a delayed command, before it acts */
void ref_command_seen(hbd_ref_t *r, uint64_t cycle) {
  uint32_t m;

  r->cmd_valid = 1;
  r->cmd_edge = cycle;
  hbd_ref_reg_expect(r, HBD_REG_STATUS, &r->cmd_status, &r->cmd_status_mask);
  hbd_ref_reg_expect(r, HBD_REG_LOAD_STATUS, &r->cmd_load, &r->cmd_load_mask);
  hbd_ref_reg_expect(r, HBD_REG_INJ_STATUS, &r->cmd_inj, &m);
  hbd_ref_reg_expect(r, HBD_REG_IRQ_STATUS, &r->cmd_irq, &m);
}

/* READ VIEW */
static uint64_t ts_at(const hbd_ref_t *r, uint64_t cycle) {
  return r->ts_base + (cycle - r->ts_edge);
}

static int counter_of(uint32_t a) {
  return a >= HBD_REG_CNT_ACCEPTED && a <= HBD_REG_CNT_DECIDED ? (int)(a - HBD_REG_CNT_ACCEPTED) / 4
                                                               : -1;
}

static void apply_window(const hbd_ref_t *r, const window_t *w, uint32_t a, read_view_t *v) {
  int k = counter_of(a);

  if (k >= 0 && w->cnt[k]) {
    if (k == K_REC_MADE && w->cleared) {
      v->mask = 0;
      v->ranged = 0;
      return;
    }
    if (!v->ranged) {
      v->lo = v->hi = v->value;
      v->ranged = 1;
    }
    if (w->cleared) {
      v->hi += w->cnt[k];
    } else {
      v->lo = v->lo > w->cnt[k] ? v->lo - w->cnt[k] : 0;
    }
    v->mask = 0;
  }
  if (a == HBD_REG_IRQ_STATUS) v->mask &= ~w->irq;
  if (a == HBD_REG_FRAME_NUM && w->frames) {
    v->lo = v->value - w->frames;
    v->hi = v->value;
    v->ranged = 1;
    v->mask = 0;
  }
  if (w->records && a == HBD_REG_REC_INFLIGHT) v->mask = 0;
  if (w->records && a == HBD_REG_STATUS) v->mask &= ~HBD_BIT(HBD_STAT_REC_BUSY);
  if (a == HBD_REG_STATUS && w == &r->win[WIN_INJECT])
    v->mask &= ~HBD_BIT(HBD_STAT_INJ_ACTIVE);
  for (int i = 0; i < WINDOW_REGS; i++)
    if (window_reg[i] == a) v->mask &= ~w->diff[i];
}

/* The read returns what the register holds in the cycle after edge cycle
   (specification, Registers). Everything fed for that edge is in the model,
   events counted at it are added, and a delayed command written at it is
   left out. */
void hbd_ref_read_setup(hbd_ref_t *r, uint64_t cycle, uint32_t addr) {
  read_view_t *v = &r->view;
  uint32_t a = addr & 0xFFCu;
  int k = counter_of(a);

  hbd_ref_advance(r, cycle);
  memset(v, 0, sizeof(*v));
  v->setup = cycle;
  v->addr = addr;
  v->err = hbd_ref_reg_expect(r, addr, &v->value, &v->mask);
  v->ranged = hbd_ref_reg_range(r, addr, &v->lo, &v->hi) != 0;
  if (v->err) return;

  for (int i = 0; i < r->events; i++) {
    const event_t *e = &r->event[i];
    if (e->edge != cycle) continue;
    if (k >= 0 && e->counter == k) v->value++;
    if (a == HBD_REG_IRQ_STATUS && e->bit >= 0) v->value |= HBD_BIT(e->bit);
  }

  /* TS_LO gives the counter of that cycle and latches its upper half */
  if (a == HBD_REG_TS_LO) {
    r->ts_hi_known = r->ts_known;
    if (r->ts_known) {
      uint64_t t = ts_at(r, cycle);
      v->value = (uint32_t)t;
      v->mask = 0xFFFFFFFFu;
      r->ts_hi = (uint32_t)(t >> 32);
    }
  }
  if (a == HBD_REG_TS_HI && r->ts_hi_known) {
    v->value = r->ts_hi;
    v->mask = 0xFFFFFFFFu;
  }

  for (int w = 0; w < WINDOWS; w++) {
    window_t *win = &r->win[w];
    if (win->open && cycle > win->until) win->open = 0;
    if (win->open) apply_window(r, win, a, v);
  }

  /* The block has not seen the command yet, whatever the windows allow */
  if (r->cmd_valid && r->cmd_edge == cycle) {
    if (a == HBD_REG_STATUS) {
      v->value = (v->value & ~CMD_STATUS_BITS) | (r->cmd_status & CMD_STATUS_BITS);
      v->mask = (v->mask & ~CMD_STATUS_BITS) | (r->cmd_status_mask & CMD_STATUS_BITS);
    }
    if (a == HBD_REG_LOAD_STATUS) {
      v->value = r->cmd_load;
      v->mask = r->cmd_load_mask;
    }
    if (a == HBD_REG_INJ_STATUS) {
      v->value = r->cmd_inj;
      v->mask = 0xFFFFFFFFu;
    }
    if (a == HBD_REG_IRQ_STATUS) {
      v->value = (v->value & ~CMD_IRQ_BITS) | (r->cmd_irq & CMD_IRQ_BITS);
      v->mask |= CMD_IRQ_BITS;
    }
  }
  v->value &= v->mask;
}

int hbd_ref_read_expect(const hbd_ref_t *r, uint32_t *value, uint32_t *mask, uint32_t *lo,
                        uint32_t *hi, int *ranged) {
  *value = r->view.value;
  *mask = r->view.mask;
  *lo = r->view.lo;
  *hi = r->view.hi;
  *ranged = r->view.ranged;
  return r->view.err;
}

uint64_t ref_decision_until(const hbd_ref_t *r, uint64_t e0) {
  return e0 + r->latency + DECISION_SLACK;
}

uint64_t ref_beat_until(uint64_t cycle) { return cycle + BEAT_SLACK - 1; }
