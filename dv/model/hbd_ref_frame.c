#include "hbd_ref.h"

#include <stdlib.h>
#include <string.h>

struct hbd_ref_fe {
  hbd_ref_hist_t hist[64];
};

hbd_ref_fe_t *hbd_ref_fe_new(void) { return (hbd_ref_fe_t *)calloc(1, sizeof(hbd_ref_fe_t)); }
void hbd_ref_fe_free(hbd_ref_fe_t *fe) { free(fe); }

/* FEATURES OF A WHOLE ACCEPTED FRAME */
int hbd_ref_fe_frame(hbd_ref_fe_t *fe, const uint16_t *pix, int w, int pixel_w, int tile_log2,
                     int x0, int y0, int tiles_x, int tiles_y, uint16_t pedestal,
                     uint16_t sat_level, uint16_t bright_thr, int hist_reset, int32_t *feat,
                     uint32_t *flags, double *dbl) {
  int tiles = tiles_x * tiles_y;
  hbd_ref_moments_t m[64];

  if (tiles < 1 || tiles > 64) return -1;
  for (int t = 0; t < tiles; t++) {
    size_t top = (size_t)(y0 + ((t / tiles_x) << tile_log2)) * (size_t)w;
    size_t left = (size_t)(x0 + ((t % tiles_x) << tile_log2));

    hbd_ref_tile_moments(pix + top + left, (size_t)w, tile_log2, pixel_w, pedestal, sat_level,
                         bright_thr, &m[t]);
    hbd_ref_features(&m[t], hist_reset ? NULL : &fe->hist[t], tile_log2, feat + 32 * t,
                     &flags[t], dbl + 32 * t);
  }
  if (hist_reset) memset(fe->hist, 0, sizeof(fe->hist));
  for (int t = 0; t < tiles; t++) hbd_ref_hist_push(&fe->hist[t], &m[t]);
  return tiles;
}

/* SCORES OF MANY VECTORS UNDER ONE IMAGE */
int hbd_ref_score_vectors(const uint8_t *img, size_t len, int trees, int depth,
                          const double *split, const int32_t *feat, const double *dbl, int n,
                          int64_t *score, int64_t *score_dbl, double *diverge) {
  hbd_ref_ens_t e;
  int cause = hbd_ref_image_check(img, len, trees, depth);

  if (cause) return cause;
  if (hbd_ref_ens_from_image(&e, img, len, trees, depth)) return -1;
  if (split && hbd_ref_ens_set_splits(&e, split, (size_t)trees * (((size_t)1 << depth) - 1))) {
    hbd_ref_ens_release(&e);
    return -1;
  }
  for (int i = 0; i < n; i++) {
    hbd_ref_ens_score(&e, feat + 32 * i, score + 4 * i);
    if (dbl) {
      hbd_ref_ens_score_dbl(&e, dbl + 32 * i, score_dbl + 4 * i, NULL);
      if (diverge) diverge[i] = hbd_ref_ens_diverge(&e, feat + 32 * i, dbl + 32 * i);
    }
  }
  hbd_ref_ens_release(&e);
  return 0;
}
