#include "hbd_ref.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define IMG_MAGIC  0x4D444248u
#define IMG_FORMAT 1u

static uint32_t rd32(const uint8_t *p) {
  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static int32_t sext(uint32_t x, int bits) {
  uint32_t sign = 1u << (bits - 1);
  x &= (sign << 1) - 1u;
  return (int32_t)(x ^ sign) - (int32_t)sign;
}

/* IMAGE LAYOUT */
size_t hbd_ref_image_bytes(int trees, int depth) {
  size_t words = (size_t)trees * (((size_t)2 << depth) - 1);
  return 16 * (4 + words / 4 + 1);
}

size_t hbd_ref_word_index(int trees, int level, int node, int tree) {
  return ((((size_t)1 << level) - 1) + (size_t)node) * (size_t)trees + (size_t)tree;
}

/* CRC-32 as in IEEE 802.3 and zlib */
uint32_t hbd_ref_crc32(const uint8_t *data, size_t len) {
  uint32_t crc = 0xFFFFFFFFu;

  for (size_t i = 0; i < len; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

/* LOAD CHECKS */
/* Only the listed header fields are checked. Reserved words, the reserved
   bits of node and leaf words and the bits above the CRC are ignored, though
   the CRC still covers them. */
static int base_ok(uint32_t w) { return (uint32_t)sext(w, 24) == w; }

int hbd_ref_image_causes(const uint8_t *img, size_t len, int trees, int depth) {
  size_t size = hbd_ref_image_bytes(trees, depth);
  int causes = 0;

  if (len < 64) return 1 << 4 | 1 << 1;
  if (rd32(img) != IMG_MAGIC || rd32(img + 4) != IMG_FORMAT) causes |= 1 << 1;
  if (rd32(img + 8) != (uint32_t)trees || rd32(img + 12) != (uint32_t)depth) causes |= 1 << 2;
  if (rd32(img + 16) < 1 || rd32(img + 16) > 4) causes |= 1 << 3;
  for (int c = 0; c < 4; c++)
    if (!base_ok(rd32(img + 24 + 4 * c))) causes |= 1 << 3;
  if (len != size) causes |= 1 << 4;
  if (len >= size && hbd_ref_crc32(img, size - 16) != rd32(img + size - 16)) causes |= 1 << 5;
  return causes;
}

int hbd_ref_image_check(const uint8_t *img, size_t len, int trees, int depth) {
  int causes = hbd_ref_image_causes(img, len, trees, depth);

  if (causes & (1 << 4)) return 4;
  for (int c = 1; c <= 5; c++)
    if (causes & (1 << c)) return c;
  return 0;
}

/* ENSEMBLE */
int hbd_ref_ens_from_image(hbd_ref_ens_t *e, const uint8_t *img, size_t len, int trees,
                           int depth) {
  size_t words = (size_t)trees * (((size_t)2 << depth) - 1);

  memset(e, 0, sizeof(*e));
  if (hbd_ref_image_check(img, len, trees, depth) != 0) return -1;
  e->trees = trees;
  e->depth = depth;
  e->classes = (int)rd32(img + 16);
  e->model_id = rd32(img + 20);
  for (int c = 0; c < 4; c++) e->base[c] = (int32_t)rd32(img + 24 + 4 * c);
  e->word = (uint32_t *)malloc(words * sizeof(uint32_t));
  if (!e->word) return -1;
  for (size_t i = 0; i < words; i++) e->word[i] = rd32(img + 64 + 4 * i);
  return 0;
}

void hbd_ref_ens_release(hbd_ref_ens_t *e) {
  free(e->word);
  free(e->split);
  e->word = NULL;
  e->split = NULL;
}

int hbd_ref_ens_set_splits(hbd_ref_ens_t *e, const double *split, size_t n) {
  if (n != (size_t)e->trees * (((size_t)1 << e->depth) - 1)) return -1;
  free(e->split);
  e->split = (double *)malloc(n * sizeof(double));
  if (!e->split) return -1;
  memcpy(e->split, split, n * sizeof(double));
  return 0;
}

static double node_split(const hbd_ref_ens_t *e, size_t index, int32_t h) {
  return e->split ? e->split[index] : (double)h;
}

static int node_feature(uint32_t w) { return (int)(w & 31u); }
static int32_t node_threshold(uint32_t w) { return sext(w >> 5, 24); }

/* Leaf node reached by tree i; fdbl selects the double evaluation. */
static int walk(const hbd_ref_ens_t *e, int tree, const int32_t *fint, const double *fdbl,
                double *min_dist) {
  int n = 0;

  for (int d = 0; d < e->depth; d++) {
    size_t index = hbd_ref_word_index(e->trees, d, n, tree);
    uint32_t w = e->word[index];
    int f = node_feature(w);
    int32_t h = node_threshold(w);
    int right;

    if (fdbl) {
      double t = node_split(e, index, h);
      double dist = fabs(fdbl[f] - t);
      right = fdbl[f] > t;
      if (min_dist && dist < *min_dist) *min_dist = dist;
    } else {
      right = fint[f] > h;
    }
    n = 2 * n + right;
  }
  return n;
}

static void add_leaf(const hbd_ref_ens_t *e, int tree, int leaf, int64_t score[4]) {
  uint32_t w = e->word[hbd_ref_word_index(e->trees, e->depth, leaf, tree)];
  score[(w >> 16) & 3u] += sext(w, 16);
}

void hbd_ref_ens_score(const hbd_ref_ens_t *e, const int32_t feat[32], int64_t score[4]) {
  for (int c = 0; c < 4; c++) score[c] = e->base[c];
  for (int i = 0; i < e->trees; i++) add_leaf(e, i, walk(e, i, feat, NULL, NULL), score);
}

void hbd_ref_ens_score_dbl(const hbd_ref_ens_t *e, const double feat[32], int64_t score[4],
                           double *min_dist) {
  if (min_dist) *min_dist = INFINITY;
  for (int c = 0; c < 4; c++) score[c] = e->base[c];
  for (int i = 0; i < e->trees; i++) add_leaf(e, i, walk(e, i, NULL, feat, min_dist), score);
}

/* Leaf index reached by one tree on an exact vector (for ECC path tracking). */
int hbd_ref_ens_leaf(const hbd_ref_ens_t *e, int tree, const int32_t feat[32]) {
  return walk(e, tree, feat, NULL, NULL);
}

/* DECISION HELPERS */
int hbd_ref_tile_winner(const int64_t score[4], const int32_t thr[4], int classes,
                        int64_t *margin) {
  int best = 0;
  int64_t best_margin = score[0] - thr[0];

  for (int c = 1; c < classes; c++) {
    int64_t m = score[c] - thr[c];
    if (m > best_margin) {
      best = c;
      best_margin = m;
    }
  }
  *margin = best_margin;
  return best;
}

/* Smallest |double feature - threshold| over the nodes at which the exact
   and double walks of a tree part, INFINITY when no tree parts. */
double hbd_ref_ens_diverge(const hbd_ref_ens_t *e, const int32_t fint[32], const double fdbl[32]) {
  double best = INFINITY;

  for (int i = 0; i < e->trees; i++) {
    int n = 0;
    for (int d = 0; d < e->depth; d++) {
      size_t index = hbd_ref_word_index(e->trees, d, n, i);
      uint32_t w = e->word[index];
      int f = node_feature(w);
      int32_t h = node_threshold(w);
      double t = node_split(e, index, h);
      int right = fint[f] > h;

      if (right != (fdbl[f] > t)) {
        double dist = fabs(fdbl[f] - t);
        if (dist < best) best = dist;
        break;
      }
      n = 2 * n + right;
    }
  }
  return best;
}
