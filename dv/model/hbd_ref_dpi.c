#include "hbd_ref_int.h"

#include <stdio.h>

/* SCALAR WRAPPERS FOR DPI-C */
int hbd_ref_dpi_pop_decision(hbd_ref_t *r, uint32_t *frame, int *injected, int *valid, int *hit,
                             int *trigger, int *tile, int *cls, uint32_t *phist,
                             uint32_t *uncertain) {
  hbd_ref_decision_t d;

  if (!hbd_ref_pop_decision(r, &d)) return 0;
  *frame = d.frame;
  *injected = d.injected;
  *valid = d.valid;
  *hit = d.hit;
  *trigger = d.trigger;
  *tile = d.tile;
  *cls = d.cls;
  *phist = d.phist;
  *uncertain = d.uncertain;
  return 1;
}

int hbd_ref_rec_check(hbd_ref_t *r, int okay, uint32_t slot, const uint8_t *got) {
  uint8_t exp[256], mask[256];
  char msg[200];
  int rc = hbd_ref_rec_write(r, okay, slot, got, exp, mask, msg, sizeof(msg));

  if (rc != 1) printf("hbd_ref: record at slot %u: %s\n", slot, msg);
  return rc;
}

uint32_t hbd_ref_reg_value(hbd_ref_t *r, uint32_t addr, uint32_t *mask) {
  uint32_t v;

  hbd_ref_reg_expect(r, addr, &v, mask);
  return v;
}

/* ACCURACY REPORT */
void hbd_ref_report(const hbd_ref_t *r) {
  const hbd_ref_stats_t *s = &r->stats;

  printf("features compared %llu, correctly rounded %llu (%.4f %%), largest error %.4f LSB",
         (unsigned long long)s->features, (unsigned long long)s->rounded,
         s->features ? 100.0 * (double)s->rounded / (double)s->features : 0.0, s->max_err_lsb);
  if (s->max_err_slot >= 0) printf(" in slot %d", s->max_err_slot);
  printf("\n");
  printf("tile decisions %llu, agree with the double ensemble %llu (%.4f %%)\n",
         (unsigned long long)s->tiles, (unsigned long long)s->tiles_agree,
         s->tiles ? 100.0 * (double)s->tiles_agree / (double)s->tiles : 0.0);
  printf("frame decisions %llu, agree %llu\n", (unsigned long long)s->frames,
         (unsigned long long)s->frames_agree);
  for (size_t i = 0; i < r->dis_count; i++) {
    const hbd_ref_disagree_t *d = &r->dis[i];
    printf("disagreement frame %u tile %d: class %d/%d hit %d/%d, nearest threshold %.6f LSB\n",
           d->frame, d->tile, d->cls_exact, d->cls_dbl, d->hit_exact, d->hit_dbl,
           d->min_dist_lsb);
  }
}
