// Reference ensemble decision for the ensemble unit testbench.
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define CLASSES 4
#define HISTORY 16
#define RESULTS 256

// Record flag bits
enum {
  F_INJECTED = 1 << 0,
  F_INVALID = 1 << 1,
  F_HIT = 1 << 2,
  F_TRIGGER = 1 << 3,
  F_HIST_RESET = 1 << 4,
  F_CLR_PERSIST = 1 << 5,
  F_DERR = 1 << 6,
  F_NO_MODEL = 1 << 7
};

typedef struct {
  int kind;  // 1 tile, 2 frame
  int frame;
  int tile;
  int cls;
  int flags;
  int phist;
  int vec_id;
  int64_t score[CLASSES];
} result_t;

static result_t results[RESULTS];
static int result_head, result_count;

// Frame state
static int64_t base[CLASSES], thr[CLASSES];
static int classes, bank_valid, injected, hist_reset, clr_persist, k_need, n_keep, frame_seq;
static int64_t tile_sum[CLASSES];
static int tile_derr, frame_derr;
static int have_winner;
static int64_t win_margin;
static result_t winner;

// Persistence history, entry 0 the newest
static int history[HISTORY];
static int history_len;

static int64_t mask_signed(int64_t value, int bits) {
  int64_t m = (int64_t)1 << (bits - 1);
  value &= ((int64_t)1 << bits) - 1;
  return (value ^ m) - m;
}

static void push_result(const result_t *r) {
  if (result_count == RESULTS) {
    fprintf(stderr, "ens_ref: result queue overflow\n");
    return;
  }
  results[(result_head + result_count) % RESULTS] = *r;
  result_count++;
}

void ens_reset(void) {
  history_len = 0;
  result_head = 0;
  result_count = 0;
  frame_seq = -1;
}

void ens_sof(int seq, const int *base_in, const int *thr_in, int classes_minus_one, int bank_valid_in,
             int injected_in, int hist_reset_in, int clr_in, int k_in, int n_in) {
  frame_seq = seq;
  for (int c = 0; c < CLASSES; c++) {
    base[c] = mask_signed(base_in[c], 24);
    thr[c] = (int64_t)(int32_t)thr_in[c];
  }
  classes = classes_minus_one + 1;
  bank_valid = bank_valid_in;
  injected = injected_in;
  hist_reset = hist_reset_in;
  clr_persist = clr_in;
  k_need = k_in;
  n_keep = n_in;
  frame_derr = 0;
  have_winner = 0;
  if (clr_persist) history_len = 0;
}

void ens_slot(int tile, int first, int last, int derr, int lanes, const int *leaf, const int *cls,
              int vec_id) {
  if (first) {
    memset(tile_sum, 0, sizeof(tile_sum));
    tile_derr = 0;
  }
  for (int lane = 0; lane < lanes; lane++) {
    tile_sum[cls[lane] & 3] += mask_signed(leaf[lane], 16);
  }
  tile_derr |= derr;
  if (!last) return;

  result_t r;
  memset(&r, 0, sizeof(r));
  r.kind = 1;
  r.frame = frame_seq;
  r.tile = tile;
  r.vec_id = vec_id;
  int64_t best = 0;
  for (int c = 0; c < CLASSES; c++) {
    r.score[c] = base[c] + tile_sum[c];
    int64_t margin = r.score[c] - thr[c];
    if (c < classes && (c == 0 || margin > best)) {
      best = margin;
      r.cls = c;
    }
  }
  r.flags = (injected ? F_INJECTED : 0) | (hist_reset ? F_HIST_RESET : 0) |
            (clr_persist ? F_CLR_PERSIST : 0) | (best >= 0 ? F_HIT : 0) |
            (tile_derr ? F_DERR | F_INVALID : 0) | (bank_valid ? 0 : F_NO_MODEL | F_INVALID);
  push_result(&r);

  frame_derr |= tile_derr;
  if (!have_winner || best > win_margin) {
    have_winner = 1;
    win_margin = best;
    winner = r;
  }
}

// Returns 1 when the frame is decided and its trigger flag in *trigger.
int ens_eof(int accepted, int corrupt, int *trigger) {
  *trigger = 0;
  if (!accepted) return 0;
  int valid = bank_valid && !corrupt && !frame_derr;
  int hit = have_winner && win_margin >= 0;
  for (int i = HISTORY - 1; i > 0; i--) history[i] = history[i - 1];
  history[0] = hit && valid;
  if (history_len < HISTORY) history_len++;
  int count = 0;
  int phist = 0;
  for (int i = 0; i < n_keep && i < history_len; i++) {
    count += history[i];
    phist |= history[i] << i;
  }
  *trigger = hit && valid && count >= k_need;

  result_t r = winner;
  r.kind = 2;
  r.frame = frame_seq;
  r.phist = phist;
  r.flags = (injected ? F_INJECTED : 0) | (hist_reset ? F_HIST_RESET : 0) |
            (clr_persist ? F_CLR_PERSIST : 0) | (hit ? F_HIT : 0) | (valid ? 0 : F_INVALID) |
            (*trigger ? F_TRIGGER : 0) | (frame_derr ? F_DERR : 0) | (bank_valid ? 0 : F_NO_MODEL);
  push_result(&r);
  return 1;
}

int ens_results(void) { return result_count; }

void ens_pop(int *kind, int *frame, int *tile, int *cls, int *flags, int *phist, int *vec_id,
             long long *score0, long long *score1, long long *score2, long long *score3) {
  result_t *r = &results[result_head];
  *kind = r->kind;
  *frame = r->frame;
  *tile = r->tile;
  *cls = r->cls;
  *flags = r->flags;
  *phist = r->phist;
  *vec_id = r->vec_id;
  *score0 = r->score[0];
  *score1 = r->score[1];
  *score2 = r->score[2];
  *score3 = r->score[3];
  result_head = (result_head + 1) % RESULTS;
  result_count--;
}

#ifdef __cplusplus
}
#endif
