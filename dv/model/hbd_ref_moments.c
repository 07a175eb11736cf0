#include "hbd_ref.h"

#include <string.h>

/* PIXEL PROCESSING */
uint32_t hbd_ref_pixel(uint16_t lane, int pixel_w, uint16_t pedestal, uint16_t sat_level,
                       uint16_t bright_thr, int *sat, int *bright) {
  uint32_t p = lane & ((1u << pixel_w) - 1u);
  uint32_t i = (p > pedestal) ? p - pedestal : 0u;

  if (sat) *sat = (p >= sat_level);
  if (bright) *bright = (i > bright_thr);
  return i;
}

/* TILE MOMENTS */
void hbd_ref_tile_moments(const uint16_t *pix, size_t stride, int tile_log2, int pixel_w,
                          uint16_t pedestal, uint16_t sat_level, uint16_t bright_thr,
                          hbd_ref_moments_t *m) {
  size_t t = (size_t)1 << tile_log2;

  memset(m, 0, sizeof(*m));
  for (size_t v = 0; v < t; v++) {
    for (size_t u = 0; u < t; u++) {
      int sat, bright;
      uint32_t i = hbd_ref_pixel(pix[v * stride + u], pixel_w, pedestal, sat_level, bright_thr,
                                 &sat, &bright);
      hbd_u128 ui = (hbd_u128)u * i;
      hbd_u128 vi = (hbd_u128)v * i;

      m->all.m00 += i;
      m->all.m10 += ui;
      m->all.m01 += vi;
      m->all.m20 += ui * u;
      m->all.m11 += ui * v;
      m->all.m02 += vi * v;
      if (bright) {
        m->bright.m00 += i;
        m->bright.m10 += ui;
        m->bright.m01 += vi;
        m->bright.m20 += ui * u;
        m->bright.m11 += ui * v;
        m->bright.m02 += vi * v;
        m->nbright++;
      }
      if (sat) m->nsat++;
      if (i > m->peak) m->peak = i;
    }
  }
}
