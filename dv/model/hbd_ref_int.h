#ifndef HBD_REF_INT_H
#define HBD_REF_INT_H

#include "hbd_ref.h"
#include "../../sw/hbd_regs.h"

/* SHADOWED SET, indexed by (offset - 0x040) / 4 */
enum {
  C_FRAME_W, C_FRAME_H, C_TILE_LOG2, C_GRID_X0, C_GRID_Y0, C_TILES_X, C_TILES_Y,
  C_PEDESTAL, C_SAT_LEVEL, C_BRIGHT_THR, C_CLASS_THR0, C_CLASS_THR1, C_CLASS_THR2,
  C_CLASS_THR3, C_PERSIST, C_RECORD_MODE, C_TRIG_WIDTH, C_REGS
};

/* COUNTERS, indexed by (offset - 0x200) / 4 */
enum {
  K_ACCEPTED, K_SHORT, K_LONG, K_MISSING, K_STRAY, K_INJ_DROP, K_APPLY_REF, K_TRIGGERS,
  K_REC_MADE, K_REC_WRITTEN, K_REC_OVERFLOW, K_REC_FAILED, K_ECC_CORR, K_ECC_UNCORR,
  K_LOADS_OK, K_LOADS_ERR, K_INJECTED, K_DECIDED, K_COUNTERS
};

/* Unknown parts of a decision or record (hbd_ref_decision_t.uncertain) */
#define U_FRAME  1u   /* frame number */
#define U_TS     2u   /* timestamp */
#define U_SCORE  4u   /* winner, class, scores and features */
#define U_HIT    8u   /* hit flag */

#define MAX_FAULTS 16

enum { BANK_EMPTY_S, BANK_LOADING_S, BANK_READY_S, BANK_LIVE_S, BANK_RETIRING_S };

typedef struct {
  size_t word;
  int bits;            /* stored bits flipped: 1 correctable, 2 uncorrectable */
} fault_t;

typedef struct {
  int state;
  int corrupt;
  int holders;
  int has_model;
  hbd_ref_ens_t ens;
  fault_t fault[MAX_FAULTS];
  int faults;
} bank_t;

/* Frame context latched at start of frame */
typedef struct {
  uint32_t frame;
  uint64_t ts;
  int ts_known;
  int bank, bank_valid;
  uint32_t model_id;
  int classes;
  int32_t thr[4];
  int injected, hist_reset, clr_persist;
  uint32_t set[C_REGS];
  int tile_log2, tiles_x, tiles_y, tiles;
  int k, n, rmode, twidth;
  int inj_id;          /* injection the frame belongs to, 0 for pixel frames */
} ctx_t;

typedef struct {
  int32_t feat[32];
  uint32_t fflags;
  double dbl[32];
  int has_dbl;
  int64_t score[4];
  int cls;
  int64_t margin;
  int hit;
  int derr;            /* read an uncorrectable word */
  int uncertain;
  int cls_dbl, hit_dbl;
  int64_t margin_dbl;
  double diverge;
} tile_t;

typedef struct rec {
  uint32_t w[64];
  uint32_t m[64];
  double dbl[32];
  int has_dbl;         /* dbl holds the double features */
  int count_stats;     /* features go into the accuracy statistics */
  uint32_t fflags;
  int injected;
  int inj_id;
  uint64_t make;       /* nominal cycle at which the block makes it */
  struct rec *next;
} rec_t;

typedef struct {
  rec_t *head, *tail;
  int count;
} recq_t;

enum { ING_IDLE, ING_OPEN, ING_DROP };
enum { INJ_IDLE, INJ_REQUESTED, INJ_RAN };

struct hbd_ref {
  /* build */
  int pixel_w, tile_max, lanes, trees, depth;
  uint32_t latency;

  /* registers */
  uint32_t shadow[C_REGS], live[C_REGS];
  uint32_t irq_status, irq_enable;
  uint32_t load_status, load_status_mask;
  uint32_t inj_status;
  uint32_t frame_num;
  uint32_t model_addr, model_len, scrub_int, ecc_inj, ecc_inj_word, ecc_inj_mask;
  uint32_t ring_base, ring_size, ring_wr, ring_rd;
  uint32_t inj_addr, inj_frames, inj_tiles;
  uint32_t ts_load_lo, ts_load_hi;
  uint32_t cnt[K_COUNTERS];
  uint32_t cnt_mask[K_COUNTERS];
  int apply_pend, swap_pend, hist_pend;
  int hist_new;        /* history reset requested after the open frame's start */

  /* timestamp: the counter holds ts_base in the cycle after edge ts_edge */
  int ts_known;
  uint64_t ts_base, ts_edge;
  uint64_t now;

  /* reset release: first edges whose beats and APB accesses are taken */
  uint64_t beats_from, apb_from;

  /* model store */
  bank_t bank[2];
  int load_busy, load_waiting, load_target;
  int load_cmd;        /* deferred CTRL.LOAD */
  uint64_t load_cmd_cycle;
  int load_cause, load_causes;
  int load_armed;
  size_t load_fault_word;
  int load_fault_bits;
  hbd_ref_ens_t load_ens;
  int load_has_ens;
  int ecc_uncertain;

  /* ingress and the pixel frame in progress */
  int ing;
  int beat, line;
  ctx_t fctx;
  hbd_ref_moments_t mom[64];
  tile_t tile[64];
  int scored;          /* tiles of the frame in progress scored so far */
  int carry_hist, carry_clr;
  int clr_next_pixel;

  /* history */
  hbd_ref_hist_t hist[64];

  /* persistence */
  uint32_t phist;

  /* injection */
  int inj;
  int inj_id;
  uint32_t inj_req_addr, inj_req_frames, inj_req_tiles;
  int inj_drops;

  /* system memory: sparse 4 KB pages with a per-beat error mark */
  struct page **page;
  size_t pages;

  /* results */
  hbd_ref_decision_t *dec;
  int *dec_inj;
  size_t dec_head, dec_count, dec_cap;
  uint64_t *trig_set;
  uint32_t *trig_width;
  size_t trig_head, trig_count, trig_cap;
  recq_t pending, buffer;
  int inflight;
  uint64_t last_make;

  /* statistics */
  hbd_ref_stats_t stats;
  hbd_ref_disagree_t *dis;
  size_t dis_count, dis_cap;
  int warnings;
};

/* hbd_ref_block.c */
void ref_warn(hbd_ref_t *r, const char *fmt, ...);
uint8_t ref_mem_byte(const hbd_ref_t *r, uint32_t addr);
int ref_mem_err(const hbd_ref_t *r, uint32_t addr, uint32_t len);
void ref_release_bank(hbd_ref_t *r, const ctx_t *c);
void ref_irq(hbd_ref_t *r, int bit);
void ref_count(hbd_ref_t *r, int counter);

/* hbd_ref_decide.c */
void ref_score_tile(hbd_ref_t *r, const ctx_t *c, tile_t *t, int tile_index);
void ref_decide(hbd_ref_t *r, const ctx_t *c, tile_t *tiles, uint64_t e0);
void ref_mask_inj_decisions(hbd_ref_t *r, int inj_id);

/* hbd_ref_records.c */
void ref_tile_record(hbd_ref_t *r, const ctx_t *c, const tile_t *t, int tile_index,
                     uint64_t make);
void ref_frame_record(hbd_ref_t *r, const ctx_t *c, const tile_t *t, int win,
                      const hbd_ref_decision_t *d, uint64_t make);
void ref_flush_records(hbd_ref_t *r, uint64_t cycle);
void ref_mask_inj_frames(hbd_ref_t *r, int inj_id);
void ref_free_records(hbd_ref_t *r);

#endif
