#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hbd_ref.h"
#include "svdpi.h"

#ifdef __cplusplus
#include "verilated.h"
extern "C" {
#endif

/* STAGING BUFFERS */
/* Verilator passes no dynamic array to an open-array argument, so variable
   buffers are filled and read one element at a time through these. */
void *hbd_tb_buf_new(long long bytes) { return calloc(1, bytes > 0 ? (size_t)bytes : 1); }
void hbd_tb_buf_free(void *b) { free(b); }
void hbd_tb_buf_set8(void *b, long long i, unsigned char v) { ((uint8_t *)b)[i] = v; }
void hbd_tb_buf_set16(void *b, long long i, unsigned short v) { ((uint16_t *)b)[i] = v; }
void hbd_tb_buf_set32(void *b, long long i, int v) { ((int32_t *)b)[i] = v; }
void hbd_tb_buf_set_real(void *b, long long i, double v) { ((double *)b)[i] = v; }
unsigned char hbd_tb_buf_get8(void *b, long long i) { return ((uint8_t *)b)[i]; }
int hbd_tb_buf_get32(void *b, long long i) { return ((int32_t *)b)[i]; }
long long hbd_tb_buf_get64(void *b, long long i) { return ((int64_t *)b)[i]; }
double hbd_tb_buf_get_real(void *b, long long i) { return ((double *)b)[i]; }

/* MODEL CALLS ON BUFFERS */
void hbd_tb_buf_mem_write(void *r, unsigned addr, void *b, unsigned len) {
  hbd_ref_mem_write((hbd_ref_t *)r, addr, (const uint8_t *)b, len);
}

unsigned hbd_tb_buf_crc32(void *b, long long len) {
  return hbd_ref_crc32((const uint8_t *)b, (size_t)len);
}

int hbd_tb_buf_image_check(void *b, long long len, int trees, int depth) {
  return hbd_ref_image_check((const uint8_t *)b, (size_t)len, trees, depth);
}

int hbd_tb_buf_image_causes(void *b, long long len, int trees, int depth) {
  return hbd_ref_image_causes((const uint8_t *)b, (size_t)len, trees, depth);
}

unsigned long long hbd_tb_buf_frame(void *r, unsigned long long c0, void *pix, int w, int h,
                                    int gap) {
  return hbd_ref_frame((hbd_ref_t *)r, c0, (const uint16_t *)pix, w, h, gap);
}

int hbd_tb_buf_fe_frame(void *fe, void *pix, int w, int pixel_w, int tile_log2, int x0, int y0,
                        int tiles_x, int tiles_y, unsigned short pedestal,
                        unsigned short sat_level, unsigned short bright_thr, int hist_reset,
                        void *feat, void *flags, void *dbl) {
  return hbd_ref_fe_frame((hbd_ref_fe_t *)fe, (const uint16_t *)pix, w, pixel_w, tile_log2, x0,
                          y0, tiles_x, tiles_y, pedestal, sat_level, bright_thr, hist_reset,
                          (int32_t *)feat, (uint32_t *)flags, (double *)dbl);
}

int hbd_tb_buf_score_vectors(void *img, long long len, int trees, int depth, void *split,
                             void *feat, void *dbl, int n, void *score, void *score_dbl,
                             void *diverge) {
  return hbd_ref_score_vectors((const uint8_t *)img, (size_t)len, trees, depth,
                               (const double *)split, (const int32_t *)feat, (const double *)dbl,
                               n, (int64_t *)score, (int64_t *)score_dbl, (double *)diverge);
}

/* ENSEMBLES */
void *hbd_tb_ens_new(void *img, long long len, int trees, int depth, int *rc) {
  hbd_ref_ens_t *e = (hbd_ref_ens_t *)calloc(1, sizeof(hbd_ref_ens_t));
  *rc = hbd_ref_ens_from_image(e, (const uint8_t *)img, (size_t)len, trees, depth);
  return e;
}

void hbd_tb_ens_free(void *e) {
  if (!e) return;
  hbd_ref_ens_release((hbd_ref_ens_t *)e);
  free(e);
}

int hbd_tb_buf_ens_set_splits(void *e, void *split, long long n) {
  return hbd_ref_ens_set_splits((hbd_ref_ens_t *)e, (const double *)split, (size_t)n);
}

unsigned hbd_tb_ens_word(void *e, long long i) { return ((hbd_ref_ens_t *)e)->word[i]; }
int hbd_tb_ens_base(void *e, int cls) { return ((hbd_ref_ens_t *)e)->base[cls]; }
unsigned hbd_tb_ens_model_id(void *e) { return ((hbd_ref_ens_t *)e)->model_id; }
int hbd_tb_ens_classes(void *e) { return ((hbd_ref_ens_t *)e)->classes; }
double hbd_tb_ens_split(void *e, long long i) {
  const hbd_ref_ens_t *x = (const hbd_ref_ens_t *)e;
  return x->split ? x->split[i] : 0.0;
}

/* STRUCTS TO SCALARS */
int hbd_tb_rec_write(void *r, int okay, unsigned slot, const unsigned char *got,
                     unsigned char *exp, unsigned char *mask, const char **msg) {
  static char text[200];
  text[0] = 0;
  int rc = hbd_ref_rec_write((hbd_ref_t *)r, okay, slot, got, exp, mask, text, sizeof(text));
  *msg = text;
  return rc;
}

int hbd_tb_pop_decision(void *r, unsigned *frame, int *injected, int *valid, int *hit,
                        int *trigger, int *derr, int *no_model, int *hist_reset,
                        int *clr_persist, int *tile, int *cls, long long *margin,
                        long long *score, unsigned *phist, int *tiles,
                        unsigned long long *e0, unsigned *uncertain) {
  hbd_ref_decision_t d;
  if (!hbd_ref_pop_decision((hbd_ref_t *)r, &d)) return 0;
  *frame = d.frame;
  *injected = d.injected;
  *valid = d.valid;
  *hit = d.hit;
  *trigger = d.trigger;
  *derr = d.derr;
  *no_model = d.no_model;
  *hist_reset = d.hist_reset;
  *clr_persist = d.clr_persist;
  *tile = d.tile;
  *cls = d.cls;
  *margin = d.margin;
  for (int i = 0; i < 4; i++) score[i] = d.score[i];
  *phist = d.phist;
  *tiles = d.tiles;
  *e0 = d.e0;
  *uncertain = d.uncertain;
  return 1;
}

void hbd_tb_get_stats(void *r, unsigned long long *features, unsigned long long *rounded,
                      double *max_err_lsb, int *max_err_slot, unsigned long long *tiles,
                      unsigned long long *tiles_agree, unsigned long long *frames,
                      unsigned long long *frames_agree, unsigned long long *disagreements) {
  hbd_ref_stats_t s;
  hbd_ref_get_stats((const hbd_ref_t *)r, &s);
  *features = s.features;
  *rounded = s.rounded;
  *max_err_lsb = s.max_err_lsb;
  *max_err_slot = s.max_err_slot;
  *tiles = s.tiles;
  *tiles_agree = s.tiles_agree;
  *frames = s.frames;
  *frames_agree = s.frames_agree;
  *disagreements = s.disagreements;
}

int hbd_tb_get_disagree(void *r, unsigned long long i, unsigned *frame, int *tile,
                        int *cls_exact, int *cls_dbl, int *hit_exact, int *hit_dbl,
                        double *min_dist_lsb) {
  hbd_ref_disagree_t d;
  if (!hbd_ref_get_disagree((const hbd_ref_t *)r, i, &d)) return 0;
  *frame = d.frame;
  *tile = d.tile;
  *cls_exact = d.cls_exact;
  *cls_dbl = d.cls_dbl;
  *hit_exact = d.hit_exact;
  *hit_dbl = d.hit_dbl;
  *min_dist_lsb = d.min_dist_lsb;
  return 1;
}

/* SIMULATOR */
/* The read checker looks for +rlast_free, which only the simulator's own
   argument list can add at run time. */
void hbd_tb_plusarg_add(const char *arg) {
#ifdef __cplusplus
  const char *argv[] = {arg};
  Verilated::commandArgsAdd(1, argv);
#else
  (void)arg;
#endif
}

/* A missing case ends the run at once, after the closing line is printed. */
void hbd_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

#ifdef __cplusplus
}
#endif
