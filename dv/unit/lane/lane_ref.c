// Reference tree store and evaluator for the scorer unit testbench.
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define FEATURES 32
#define POOL 48
#define VECTORS 4096
#define BANKS 2

// HSIAO (39,32) CODE
// Column i is the check pattern of data bit i, row 0 in bit 0.
static const uint8_t h_columns[32] = {
    0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19, 0x1a, 0x1c, 0x23, 0x25, 0x26,
    0x29, 0x2a, 0x2c, 0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49,
    0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62, 0x64, 0x68};

static uint8_t check_bits(uint32_t data) {
  uint8_t check = 0;
  for (int i = 0; i < 32; i++) {
    if ((data >> i) & 1u) check ^= h_columns[i];
  }
  return check;
}

static uint64_t encode(uint32_t data) {
  return ((uint64_t)check_bits(data) << 32) | data;
}

// Data as a decoder delivers it: a single-bit error is corrected, anything
// else is passed through unchanged.
static uint32_t decode(uint64_t code, int *single, int *twice) {
  uint32_t data = (uint32_t)code;
  uint8_t syndrome = check_bits(data) ^ (uint8_t)((code >> 32) & 0x7f);
  *single = 0;
  *twice = 0;
  if (syndrome == 0) return data;
  for (int i = 0; i < 32; i++) {
    if (syndrome == h_columns[i]) {
      *single = 1;
      return data ^ (1u << i);
    }
  }
  for (int i = 0; i < 7; i++) {
    if (syndrome == (1u << i)) {
      *single = 1;
      return data;
    }
  }
  *twice = 1;
  return data;
}

// RANDOM NUMBERS
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint64_t next_rand(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int32_t sext24(uint32_t value) {
  value &= 0xffffffu;
  return (value & 0x800000u) ? (int32_t)(value | 0xff000000u) : (int32_t)value;
}

// MODEL STORE
static int lanes, trees, depth, slots;
static uint64_t *store[BANKS];  // [level][lane][slot][node] per bank
static size_t level_base[16];
static size_t bank_words;
static int32_t pool[BANKS][POOL];
static int32_t vectors[VECTORS][FEATURES];
static uint32_t vector_flags[VECTORS];
static int tb_failures = 0;
static long equal_compares = 0;
static long level_hits[16][2];  // corrected and uncorrectable words read per level

static size_t word_index(int level, int lane, int slot, int node) {
  return level_base[level] + (((size_t)lane * slots + slot) << level) + node;
}

void ref_init(int lanes_in, int trees_in, int depth_in, long long seed) {
  lanes = lanes_in;
  trees = trees_in;
  depth = depth_in;
  slots = trees / lanes;
  rng_state ^= (uint64_t)seed * 0xD1B54A32D192ED03ull;
  bank_words = 0;
  for (int level = 0; level <= depth; level++) {
    level_base[level] = bank_words;
    bank_words += ((size_t)lanes * slots) << level;
  }
  for (int bank = 0; bank < BANKS; bank++) {
    free(store[bank]);
    store[bank] = (uint64_t *)calloc(bank_words, sizeof(uint64_t));
    for (size_t i = 0; i < bank_words; i++) store[bank][i] = encode(0);
  }
}

long long ref_rand(void) { return (long long)next_rand(); }

// Thresholds come from a small pool per bank, and vectors draw features from
// the same pool, so that features equal to a threshold are common.
void ref_gen_model(int bank, int zero_tree_pct) {
  static const int32_t edges[6] = {-8388608, 8388607, 0, -1, 1, -8388607};
  for (int i = 0; i < POOL; i++) {
    pool[bank][i] = (i < 6) ? edges[i] : sext24((uint32_t)next_rand());
  }
  for (int tree = 0; tree < trees; tree++) {
    int lane = tree % lanes;
    int slot = tree / lanes;
    int zero = (int)(next_rand() % 100) < zero_tree_pct;
    for (int level = 0; level < depth; level++) {
      for (int node = 0; node < (1 << level); node++) {
        uint32_t feature = (uint32_t)(next_rand() % FEATURES);
        int32_t threshold = pool[bank][next_rand() % POOL];
        uint32_t word = feature | (((uint32_t)threshold & 0xffffffu) << 5);
        store[bank][word_index(level, lane, slot, node)] = encode(word);
      }
    }
    for (int node = 0; node < (1 << depth); node++) {
      uint32_t leaf = zero ? 0 : (uint32_t)(next_rand() & 0xffffu);
      uint32_t cls = (uint32_t)(next_rand() & 3u);
      store[bank][word_index(depth, lane, slot, node)] = encode(leaf | (cls << 16));
    }
  }
}

long long ref_code(int bank, int level, int lane, int slot, int node) {
  return (long long)store[bank][word_index(level, lane, slot, node)];
}

long long ref_encode(int data) { return (long long)encode((uint32_t)data); }

// Flips one or two distinct bits of a stored word and returns the new code.
long long ref_corrupt(int bank, int level, int lane, int slot, int node, int bits) {
  uint64_t *word = &store[bank][word_index(level, lane, slot, node)];
  int first = (int)(next_rand() % 39);
  *word ^= 1ull << first;
  if (bits > 1) {
    int second = first;
    while (second == first) second = (int)(next_rand() % 39);
    *word ^= 1ull << second;
  }
  return (long long)*word;
}

void ref_gen_vector(int id, int bank) {
  int32_t *vec = vectors[id % VECTORS];
  for (int i = 0; i < FEATURES; i++) {
    int kind = (int)(next_rand() % 8);
    int32_t base = pool[bank][next_rand() % POOL];
    if (kind < 4) {
      vec[i] = base;
    } else if (kind == 4) {
      vec[i] = sext24((uint32_t)(base + 1));
    } else if (kind == 5) {
      vec[i] = sext24((uint32_t)(base - 1));
    } else {
      vec[i] = sext24((uint32_t)next_rand());
    }
  }
  vector_flags[id % VECTORS] = (uint32_t)next_rand();
}

int ref_feature(int id, int index) { return vectors[id % VECTORS][index]; }

int ref_vector_flags(int id) { return (int)vector_flags[id % VECTORS]; }

// Walks tree (slot, lane) of a bank over a vector.
void ref_eval(int bank, int lane, int slot, int id, int *leaf, int *cls, int *corrected,
              int *uncorrectable) {
  const int32_t *vec = vectors[id % VECTORS];
  int node = 0;
  int single, twice;
  *corrected = 0;
  *uncorrectable = 0;
  for (int level = 0; level < depth; level++) {
    uint32_t word = decode(store[bank][word_index(level, lane, slot, node)], &single, &twice);
    *corrected |= single;
    *uncorrectable |= twice;
    level_hits[level][0] += single;
    level_hits[level][1] += twice;
    int feature = (int)(word & 31u);
    int32_t threshold = sext24(word >> 5);
    if (vec[feature] == threshold) equal_compares++;
    node = 2 * node + (vec[feature] > threshold ? 1 : 0);
  }
  uint32_t word = decode(store[bank][word_index(depth, lane, slot, node)], &single, &twice);
  *corrected |= single;
  *uncorrectable |= twice;
  level_hits[depth][0] += single;
  level_hits[depth][1] += twice;
  *leaf = (int)(word & 0xffffu);
  *cls = (int)((word >> 16) & 3u);
}

int ref_level_hits(int level, int uncorrectable) {
  return level_hits[level][uncorrectable] > 0x7fffffff ? 0x7fffffff
                                                       : (int)level_hits[level][uncorrectable];
}

int ref_equal_count(void) { return equal_compares > 0x7fffffff ? 0x7fffffff : (int)equal_compares; }

void tb_fail(const char *what) {
  tb_failures++;
  if (tb_failures <= 20) fprintf(stderr, "FAIL: %s\n", what);
}

int tb_failures_seen(void) { return tb_failures; }

#ifdef __cplusplus
}
#endif
