#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

using namespace tb;

namespace tb_records {
void test_records_hold();
void test_records_release();
}

namespace tb_rules {
void test_rules_load_order();
void test_rules_winner_tie();
void test_rules_dlog_clamp();
void test_rules_reset_set();
void test_rules_ring_rd();
void test_rules_inject_edge();
void test_rules_inject_handover();
void test_rules_ready_find();
}

namespace tb_rules2 {
void test_rules2_read_edge();
void test_rules2_apply_inject();
void test_rules2_ctrl_bits();
void test_rules2_status_behind();
void test_rules2_load_busy();
void test_rules2_write_response();
void test_rules2_frame_length();
}

namespace tb_errors {
void test_errors_load_read();
void test_errors_inject_read();
void test_errors_write();
void test_errors_stream();
void test_errors_registers();
void test_errors_image();
void test_errors_ecc();
void test_errors_reset();
}

namespace {

// MEMORY MAP OF THE TESTS
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kImageC = 0x00200000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;

uint32_t all_irqs() { return HBD_BIT(HBD_IRQ_W) - 1u; }

// BRING-UP
void bring_up(uint32_t ring_slots = kRingSlots, uint64_t reader_period = 300) {
  rd(HBD_REG_ID);
  rd(HBD_REG_BUILD0);
  rd(HBD_REG_BUILD1);
  const uint64_t ts0 = 0x0000000200001000ull;
  wr(HBD_REG_TS_LOAD_LO, (uint32_t)ts0);
  wr(HBD_REG_TS_LOAD_HI, (uint32_t)(ts0 >> 32));
  ctrl(HBD_CTRL_TS_LOAD);
  uint64_t loaded = last_access_edge();

  // the counter holds ts0 in the cycle after the write edge and counts every
  // cycle; a read shows the value of its access cycle or the one before
  uint32_t lo = rd_raw(HBD_REG_TS_LO);
  uint64_t at = last_access_edge();
  uint32_t hi = rd_raw(HBD_REG_TS_HI);
  uint64_t ts = (uint64_t)hi << 32 | lo;
  uint64_t want = ts0 + (at - 1 - loaded);
  check(ts == want || ts + 1 == want, "timestamp 0x%016llx read at edge %llu, expected 0x%016llx",
        (unsigned long long)ts, (unsigned long long)at, (unsigned long long)want);
  wr(HBD_REG_IRQ_ENABLE, all_irqs());
  if (ring_slots) {
    ring_setup(kRing, ring_slots);
    ring_reader(reader_period);
  }
}

// MODEL STORE
// Polls STATUS like software and tells the model when LOAD_BUSY fell.
void wait_load(uint64_t timeout = 400000) {
  uint64_t start = now();
  wait(16);
  for (;;) {
    uint32_t s = rd_raw(HBD_REG_STATUS);
    if (!(s & HBD_BIT(HBD_STAT_LOAD_BUSY))) break;
    if (now() - start > timeout) {
      check(false, "load still busy after %llu cycles", (unsigned long long)timeout);
      return;
    }
    wait(32);
  }
  hbd_ref_load_done(model(), last_access_edge());
  rd(HBD_REG_STATUS);
  rd(HBD_REG_LOAD_STATUS);
}

void start_load(uint32_t addr, const std::vector<uint8_t> &image, uint32_t len = 0) {
  mem_put(addr, image);
  wr(HBD_REG_MODEL_ADDR, addr);
  wr(HBD_REG_MODEL_LEN, len ? len : (uint32_t)image.size());
  ctrl(HBD_CTRL_LOAD);
}

void load(uint32_t addr, const std::vector<uint8_t> &image, uint32_t len = 0) {
  start_load(addr, image, len);
  wait_load();
}

// Polls STATUS until INJ_ACTIVE falls and tells the model.
void wait_inject(uint64_t timeout = 2000000) {
  uint64_t start = now();
  wait(16);
  for (;;) {
    uint32_t s = rd_raw(HBD_REG_STATUS);
    if (!(s & HBD_BIT(HBD_STAT_INJ_ACTIVE))) break;
    if (now() - start > timeout) {
      check(false, "injection still active after %llu cycles", (unsigned long long)timeout);
      return;
    }
    wait(64);
  }
  hbd_ref_inject_done(model(), last_access_edge());
  rd(HBD_REG_STATUS);
  rd(HBD_REG_INJ_STATUS);
}

// SHADOWED SET
struct SetOpts {
  int rmode = 2;
  int k = 1;
  int n = 1;
  int twidth = 4;
  long tile_log2 = -1;  // overrides of the case's geometry
  long tiles_x = -1;
  long tiles_y = -1;
  long grid_x0 = -1;
  long grid_y0 = -1;
  long width = -1;
  long height = -1;
  long bright_thr = -1;
  bool all_hit = false;  // class thresholds at the most negative value, so every tile hits
};

long pick(long override_value, long value) { return override_value >= 0 ? override_value : value; }

void write_set(const Case &c, const Ensemble *e, const SetOpts &o = SetOpts()) {
  auto set = [&c](const char *k) {
    auto p = c.set.find(k);
    return p == c.set.end() ? 0L : p->second;
  };
  wr(HBD_REG_FRAME_W, (uint32_t)pick(o.width, c.width));
  wr(HBD_REG_FRAME_H, (uint32_t)pick(o.height, c.height));
  wr(HBD_REG_TILE_LOG2, (uint32_t)pick(o.tile_log2, set("tile_log2")));
  wr(HBD_REG_GRID_X0, (uint32_t)pick(o.grid_x0, set("grid_x0")));
  wr(HBD_REG_GRID_Y0, (uint32_t)pick(o.grid_y0, set("grid_y0")));
  wr(HBD_REG_TILES_X, (uint32_t)pick(o.tiles_x, set("tiles_x")));
  wr(HBD_REG_TILES_Y, (uint32_t)pick(o.tiles_y, set("tiles_y")));
  wr(HBD_REG_PEDESTAL, (uint32_t)set("pedestal"));
  wr(HBD_REG_SAT_LEVEL, (uint32_t)set("sat_level"));
  wr(HBD_REG_BRIGHT_THR, (uint32_t)pick(o.bright_thr, set("bright_thr")));
  for (int i = 0; i < 4; i++) {
    uint32_t thr = e ? (uint32_t)e->thr[i] : HBD_RST_CLASS_THR;
    wr(HBD_REG_CLASS_THR0 + 4u * (uint32_t)i, o.all_hit ? 0x80000000u : thr);
  }
  wr(HBD_REG_PERSIST, (uint32_t)o.k << HBD_PERSIST_K_LSB | (uint32_t)o.n << HBD_PERSIST_N_LSB);
  wr(HBD_REG_RECORD_MODE, (uint32_t)o.rmode);
  wr(HBD_REG_TRIG_WIDTH, (uint32_t)o.twidth);
}

// DOUBLE FEATURES FOR THE FIGURES
// Follows the block's history over accepted frames with the model's frame
// helper, so every tile record can be set against the double ensemble.
class FeatureChain {
 public:
  FeatureChain() : fe_(hbd_ref_fe_new()) {}
  ~FeatureChain() { hbd_ref_fe_free(fe_); }
  FeatureChain(const FeatureChain &) = delete;
  FeatureChain &operator=(const FeatureChain &) = delete;

  std::vector<double> frame(const Case &c, const Frame &f, bool hist_reset, int *tiles) {
    auto set = [&c](const char *k) { return (int)c.set.at(k); };
    int n = set("tiles_x") * set("tiles_y");
    std::vector<int32_t> feat((size_t)n * 32);
    std::vector<uint32_t> flags((size_t)n);
    std::vector<double> dbl((size_t)n * 32);
    hbd_ref_fe_frame(fe_, f.pix.data(), f.w, build.pixel_w, set("tile_log2"), set("grid_x0"),
                     set("grid_y0"), set("tiles_x"), set("tiles_y"), (uint16_t)set("pedestal"),
                     (uint16_t)set("sat_level"), (uint16_t)set("bright_thr"), hist_reset ? 1 : 0,
                     feat.data(), flags.data(), dbl.data());
    *tiles = n;
    return dbl;
  }

 private:
  hbd_ref_fe_t *fe_;
};

// CLOSING CHECKS
void final_registers() {
  static const uint32_t regs[] = {
      HBD_REG_ID,          HBD_REG_BUILD0,      HBD_REG_BUILD1,    HBD_REG_STATUS,
      HBD_REG_IRQ_STATUS,  HBD_REG_IRQ_ENABLE,  HBD_REG_LOAD_STATUS, HBD_REG_INJ_STATUS,
      HBD_REG_FRAME_NUM,   HBD_REG_MODEL_ID0,   HBD_REG_MODEL_ID1, HBD_REG_RING_BASE,
      HBD_REG_RING_SIZE,   HBD_REG_RING_WR,     HBD_REG_RING_RD,   HBD_REG_REC_INFLIGHT};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));

  // irq_o follows IRQ_STATUS & IRQ_ENABLE, and drops once the status is cleared
  uint32_t status = rd(HBD_REG_IRQ_STATUS);
  uint32_t enable = rd(HBD_REG_IRQ_ENABLE);
  check(irq_level() == ((status & enable) != 0), "irq_o %d with IRQ_STATUS 0x%04x, IRQ_ENABLE 0x%04x",
        irq_level(), status, enable);
  wr(HBD_REG_IRQ_STATUS, status);
  wait(4);
  status = rd(HBD_REG_IRQ_STATUS);
  wait(2);
  check(irq_level() == ((status & enable) != 0), "irq_o %d after clearing, IRQ_STATUS 0x%04x",
        irq_level(), status);
}

// Lets the stream, the pipeline and the recorder run dry, then compares
// every register the model predicts.
void finish(uint64_t drain_timeout = 400000) {
  wait_stream();
  wait(build.latency + 300);
  drain(drain_timeout);
  wait(600);
  ring_reader_stop();
  wait(400);
  final_registers();
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
  info("records checked %llu, read from the ring %llu, triggers %llu, beats %llu",
       (unsigned long long)records_checked(), (unsigned long long)ring_records_read(),
       (unsigned long long)triggers_seen(), (unsigned long long)beats_transferred());
}

StreamOpts traffic(double p_idle = 0.05) {
  StreamOpts o;
  o.p_idle = p_idle;
  o.line_gap = rand_range(0, 6);
  o.after = rand_range(20, 400);
  return o;
}

StreamOpts back_to_back(int idle = 1) {
  StreamOpts o;
  o.after = idle;
  return o;
}

void wait_started(int tag) {
  wait_for([tag] { return frame_number(tag) != 0; }, 20000000, "a frame to start");
}

void wait_ended(int tag) {
  wait_for([tag] { return stream_idle() || last_beat_edge(tag) != 0; }, 20000000, "a frame to end");
}

bool small_build() { return build.tile_max == 64; }

std::string case_name(const std::string &suffix) {
  const char *prefix = small_build()              ? "top_small_"
                       : build.tile_max == 256  ? "top_middle_"
                       : build.tile_max == 1024 ? "top_large_"
                                                : "top_default_";
  return prefix + suffix;
}

int frame_index(const Case &c, const std::string &kind) {
  for (size_t i = 0; i < c.frame_kind.size(); i++)
    if (c.frame_kind[i] == kind) return (int)i;
  check(false, "case %s has no %s frame", c.name.c_str(), kind.c_str());
  return 0;
}

int scene_frames(const Case &c) {
  int n = 0;
  for (const auto &k : c.frame_kind) n += k == "scene";
  return n;
}

std::vector<Beat> frame_beats(const Frame &f, int lines = -1) {
  std::vector<Beat> out;
  int h = lines < 0 ? f.h : lines;
  for (int y = 0; y < h; y++)
    for (int b = 0; b < f.w / 4; b++) {
      Beat x;
      for (int k = 0; k < 4; k++)
        x.data |= (uint64_t)f.pix[(size_t)y * (size_t)f.w + 4u * (size_t)b + (size_t)k] << (16 * k);
      x.user = y == 0 && b == 0;
      x.last = b == f.w / 4 - 1;
      out.push_back(x);
    }
  return out;
}

void start_case(const Case &c, const Ensemble &e, uint32_t image, const SetOpts &o = SetOpts()) {
  load(image, e.image);
  write_set(c, &e, o);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
}

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
int rec_tile(const Record &r) { return (int)((r.w[0] >> 16) & 0x3F); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }
int32_t rec_feature(const Record &r, int slot) { return (int32_t)r.w[16 + slot]; }

// SMOKE
void test_smoke() {
  const Case &c = load_case(case_name("main256"));
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic(0.0));
  send_frame(c.frames[1], traffic(0.0));
  finish();
}

// MAIN PATH
// Every case of the list in turn: a model loaded and swapped in with the
// case's set, its frames streamed with gaps under bus backpressure, and a
// second model loaded during traffic and swapped in halfway through.
void main_path(const std::vector<std::string> &names, bool enforce) {
  bring_up();
  bus(BusConfig());
  uint32_t images[2] = {kImageA, kImageB};
  int slot = 0;

  for (const auto &name : names) {
    const Case &c = load_case(name);
    FeatureChain chain;
    for (const auto &e : c.ens) onnx_register(e);
    start_case(c, c.ens[0], images[slot]);
    slot ^= 1;

    size_t n = c.frames.size();
    size_t swap_at = c.ens.size() > 1 ? n / 2 : n;
    int previous = 0;
    for (size_t j = 0; j < n; j++) {
      if (j == swap_at) {
        // second model: loaded while the first half streams, swapped in with
        // its thresholds once the last frame of the first half has started
        const Ensemble &second = c.ens[1];
        start_load(images[slot], second.image);
        wait_load();
        slot ^= 1;
        write_set(c, &second);
        wait_started(previous);
        wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
      }
      int tiles = 0;
      std::vector<double> dbl = chain.frame(c, *c.frames[j], j == 0, &tiles);
      previous = send_frame(c.frames[j], traffic());
      measure_frame(previous, dbl, tiles);
    }
    wait_stream();
    wait(build.latency + 200);
  }
  finish();
  report_figures(enforce);
}

void test_main() {
  if (small_build())
    main_path({case_name("main256"), case_name("main512")}, false);
  else
    main_path({case_name("main256"), case_name("t128"), case_name("t256")}, false);
}

// ACCURACY FIGURES
// Many frames at T = 64 with thresholds drawn from training frames of another
// seed, so the figures rest on more than a thousand tile-frames.
void test_accuracy() { main_path({case_name("acc")}, true); }

// The same frames with thresholds drawn from their own features. Many
// thresholds then sit on a feature value, so only the 1 LSB rule is enforced.
void test_stress() { main_path({case_name("stress")}, false); }

// One case named by +case=NAME, for debugging: its first model, its set and
// all of its frames.
void test_case() {
  const Case &c = load_case(plusarg("case"));
  FeatureChain chain;
  bring_up();
  onnx_register(c.ens[0]);
  start_case(c, c.ens[0], kImageA);
  for (size_t j = 0; j < c.frames.size(); j++) {
    int tiles = 0;
    std::vector<double> dbl = chain.frame(c, *c.frames[j], j == 0, &tiles);
    measure_frame(send_frame(c.frames[j], traffic()), dbl, tiles);
  }
  finish();
  report_figures(false);
}

// RESET UNDER TRAFFIC
// Resets in mid-frame with records in flight, during a model load, and while
// a triggering frame is in the pipeline. After each one the block is brought
// up again and checked against the reset model.
void test_reset() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  int t1 = send_frame(c.frames[1], traffic());
  wait_started(t1);
  wait((uint64_t)rand_range(2000, 9000));
  reset(12);

  bring_up();
  start_load(kImageB, c.ens[1].image);
  wait(300);
  reset(5);

  bring_up();
  SetOpts hit;
  hit.all_hit = true;
  start_case(c, c.ens[1], kImageB, hit);
  for (int j = 2; j < 5; j++) send_frame(c.frames[j % scenes], traffic());
  int t5 = send_frame(c.frames[5 % scenes], traffic());
  wait_ended(t5);
  wait((uint64_t)rand_range(50, (int)build.latency - 20));
  reset(3);

  bring_up();
  start_case(c, c.ens[0], kImageA);
  for (int j = 6; j < 9; j++) send_frame(c.frames[j % scenes], traffic());
  finish();
}

// CORNER CASES
void test_corners() {
  const Case &c = load_case(case_name("main256"));
  const Case &t = load_case(case_name("thr"));
  const int full = (1 << build.pixel_w) - 1;
  const long pedestal = c.set.at("pedestal");
  const long sat_level = c.set.at("sat_level");
  const int tiles = (int)(c.set.at("tiles_x") * c.set.at("tiles_y"));
  bring_up();

  // Empty tile, single bright pixel and a tile at all-ones, checked against
  // the model and against the rules the specification states for them.
  start_case(c, c.ens[0], kImageA);
  int t_empty = send_frame(c.frames[frame_index(c, "empty_tile")], traffic());
  int t_single = send_frame(c.frames[frame_index(c, "single_pixel")], traffic());
  int t_sat = send_frame(c.frames[frame_index(c, "saturated_tile")], traffic());
  int seen_empty = 0, seen_single = 0, seen_sat = 0;
  on_record([&, t_empty, t_single, t_sat, full, pedestal, sat_level, tiles](const Record &r) {
    if (rec_type(r) != 1 || !r.okay) return;
    uint32_t fflags = r.w[6];
    if (r.w[1] == frame_number(t_empty) && rec_tile(r) == 0) {
      seen_empty++;
      check((fflags & 0x7Fu) == 0x7Fu && rec_feature(r, 0) == -(1 << 23),
            "empty tile: slots 0 to 6 take their defaults (flags 0x%08x, LOGFLUX_A %d)", fflags,
            rec_feature(r, 0));
    }
    if (r.w[1] == frame_number(t_single) && rec_tile(r) == std::min(1, tiles - 1)) {
      seen_single++;
      check(rec_feature(r, 3) == 0 && rec_feature(r, 4) == 0 && rec_feature(r, 5) == 0,
            "single pixel: VARX_A, VARY_A, COV_A are %d %d %d", rec_feature(r, 3),
            rec_feature(r, 4), rec_feature(r, 5));
      check(rec_feature(r, 10) == 0 && rec_feature(r, 11) == 0 && rec_feature(r, 12) == 0 &&
                (fflags >> 13 & 1),
            "single bright pixel: VARX_B, VARY_B, COV_B are %d %d %d, ELONG_B flag %u",
            rec_feature(r, 10), rec_feature(r, 11), rec_feature(r, 12), fflags >> 13 & 1);
    }
    if (r.w[1] == frame_number(t_sat) && rec_tile(r) == std::min(2, tiles - 1)) {
      seen_sat++;
      check(rec_feature(r, 16) == full - pedestal, "saturated tile: PEAK %d, expected %ld",
            rec_feature(r, 16), full - pedestal);
      check(rec_feature(r, 15) == (full >= sat_level ? (1 << 22) : 0),
            "saturated tile: AREA_SAT %d", rec_feature(r, 15));
      check(rec_feature(r, 5) == 0 && rec_feature(r, 6) == 0 && !(fflags >> 6 & 1),
            "flat tile: COV_A %d and ELONG_A %d computed as zero", rec_feature(r, 5),
            rec_feature(r, 6));
    }
  });
  wait_stream();
  wait(build.latency + 300);

  // A feature exactly on its threshold goes left: a stump on one slot, its
  // threshold taken from one tile's value.
  const Ensemble &stump = t.ens[0];
  int slot = (int)(stump.ens.word[0] & 0x1F);
  int32_t thr = (int32_t)(stump.ens.word[0] << 3) >> 8;  // bits 28:5, signed
  int32_t value = 0;
  for (int i = 0; i < (1 << build.depth); i++) {
    size_t idx = hbd_ref_word_index(build.trees, build.depth, i, 0);
    int32_t leaf = (int16_t)(stump.ens.word[idx] & 0xFFFF);
    if (leaf) value = leaf;
  }
  uint64_t on_threshold = 0, stump_records = 0;
  std::set<uint32_t> stump_frames;
  on_record([&, slot, thr, value](const Record &r) {
    if (rec_type(r) != 1 || !r.okay || r.w[4] != stump.model_id) return;
    if (rec_flags(r) & 0x42) return;
    int32_t f = rec_feature(r, slot);
    int32_t score0 = (int32_t)r.w[8];
    int32_t want = stump.ens.base[0] + (f > thr ? value : 0);
    stump_records++;
    if (f == thr) on_threshold++;
    check(score0 == want, "stump on slot %d threshold %d: feature %d gives score %d, expected %d",
          slot, thr, f, score0, want);
  });
  onnx_register(stump);
  start_case(t, stump, kImageB);
  for (size_t j = 0; j < t.frames.size(); j++) send_frame(t.frames[j], traffic());
  wait_stream();
  wait(build.latency + 300);

  // The same threshold from injected vectors: on it, one LSB below, one above.
  std::vector<uint8_t> vec(3 * 128, 0);
  int32_t probe[3] = {thr, thr - 1, thr + 1};
  for (int v = 0; v < 3; v++) {
    uint32_t w = (uint32_t)probe[v] & 0xFFFFFFu;
    for (int b = 0; b < 4; b++) vec[(size_t)v * 128 + 4u * (size_t)slot + (size_t)b] = (uint8_t)(w >> (8 * b));
  }
  mem_put(kInject, vec);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 3);
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  wait(600);

  // A swap request on a frame's last beat is taken by the next frame, one on
  // a tuser beat by that frame, one an edge after the tuser by the next.
  load(kImageC, c.ens[1].image);
  write_set(c, &c.ens[0]);
  ctrl(HBD_CTRL_APPLY);
  int a = send_frame(c.frames[0], traffic());
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), a, c.height - 1, c.width / 4 - 1, 0);
  send_frame(c.frames[1], traffic());
  wait_stream();
  load(kImageA, c.ens[0].image);
  int b = send_frame(c.frames[2], traffic());
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), b, 0, 0, 0);
  wait_stream();
  load(kImageC, c.ens[1].image);
  int d = send_frame(c.frames[3], traffic());
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), d, 0, 0, 1);
  send_frame(c.frames[4], traffic());
  finish();

  check(seen_empty == 1 && seen_single == 1 && seen_sat == 1,
        "corner records seen: empty %d, single pixel %d, saturated %d", seen_empty, seen_single,
        seen_sat);
  check(on_threshold > 0, "no tile record with the feature exactly on the threshold (%llu stump records)",
        (unsigned long long)stump_records);
  info("stump records %llu, %llu of them exactly on the threshold", (unsigned long long)stump_records,
       (unsigned long long)on_threshold);
}

// AXI4-STREAM GLITCHES
// Short, long and missing lines, tuser on consecutive beats, tuser held for a
// line, tuser on a last beat, stray beats and a discard on the last line, each
// followed by a clean frame that must be scored as the model scores it.
void test_glitch() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const int beats = c.width / 4;
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(frame(0), traffic());

  StreamOpts g = traffic();
  g.short_line = 5;
  g.short_beat = 10;
  send_frame(frame(1), g);
  send_frame(frame(2), traffic());

  g = traffic();
  g.long_line = 100;
  g.long_extra = 3;
  send_frame(frame(3), g);
  send_frame(frame(4), traffic());

  g = traffic();
  g.lines = 2 * c.height / 3;
  g.after = 5;
  send_frame(frame(5), g);
  send_frame(frame(6), traffic());

  std::vector<Beat> run = frame_beats(*frame(7), 1);
  run.resize(6);
  for (auto &x : run) x.user = true;
  send_beats(run, back_to_back(0));
  send_frame(frame(0), traffic());

  run = frame_beats(*frame(1), 1);
  for (auto &x : run) x.user = true;
  send_beats(run, back_to_back(3));
  send_frame(frame(2), traffic());

  run = frame_beats(*frame(5), 1);
  run.resize(20);
  run[0].user = false;
  send_beats(run, back_to_back(9));
  send_frame(frame(3), traffic());

  // Discards on the last line come last: a tile whose segment of that line
  // ended before the discard is a case the specification leaves open.
  run = frame_beats(*frame(3));
  run.back().user = true;
  send_beats(run, back_to_back(7));
  send_frame(frame(4), traffic());

  g = traffic();
  g.short_line = c.height - 1;
  g.short_beat = beats / 2;
  send_frame(frame(6), g);
  send_frame(frame(7), traffic());
  send_frame(frame(0), traffic());
  finish();
}

// DESIGN REVIEW 1
// A tile empty in one frame and bright in the next, and quiet frames in which
// no pixel is bright.
void test_review_empty() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int empty = frame_index(c, "empty_tile");
  bring_up();
  start_case(c, e, kImageA);
  send_frame(c.frames[0], traffic());
  send_frame(c.frames[empty], traffic());
  int t_after = send_frame(c.frames[1], traffic());
  int t2 = send_frame(c.frames[2], traffic());

  uint64_t quiet_records = 0, after_records = 0;
  std::set<uint32_t> quiet;
  on_record([&, t_after](const Record &r) {
    if (rec_type(r) != 1 || !r.okay) return;
    uint32_t fflags = r.w[6];
    if (quiet.count(r.w[1])) {
      quiet_records++;
      // every bright-set slot and the bright offsets take their defaults
      check((fflags & 0x01823F80u) == 0x01823F80u,
            "quiet frame %u tile %d: bright-set flags 0x%08x", r.w[1], rec_tile(r), fflags);
    }
    if (r.w[1] == frame_number(t_after) && rec_tile(r) == 0) {
      after_records++;
      // previous entry empty: DLOGFLUX, DCX and DCY default, DLOGMIN and DPEAK computed
      check((fflags >> 18 & 1) && (fflags >> 21 & 1) && (fflags >> 22 & 1) && !(fflags >> 19 & 1) &&
                !(fflags >> 20 & 1),
            "tile bright after empty: temporal flags 0x%08x", fflags);
    }
  });

  SetOpts q;
  q.bright_thr = 0xFFFF;
  write_set(c, &e, q);
  wait_started(t2);
  ctrl(HBD_CTRL_APPLY);
  int q1 = send_frame(c.frames[3], traffic());
  int q2 = send_frame(c.frames[4], traffic());
  int q3 = send_frame(c.frames[empty], traffic());
  int q4 = send_frame(c.frames[5], traffic());
  wait_started(q1);
  quiet.insert(frame_number(q1));
  wait_started(q2);
  quiet.insert(frame_number(q2));
  wait_started(q3);
  quiet.insert(frame_number(q3));
  write_set(c, &e);
  wait_started(q4);
  quiet.insert(frame_number(q4));
  ctrl(HBD_CTRL_APPLY);
  send_frame(c.frames[6], traffic());
  send_frame(c.frames[7], traffic());
  finish();
  check(quiet_records > 0 && after_records == 1, "design review 1 records: %llu quiet, %llu after empty",
        (unsigned long long)quiet_records, (unsigned long long)after_records);
}

void set_injection(const Case &c) {
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, (uint32_t)c.inj_frames);
  wr(HBD_REG_INJ_TILES, (uint32_t)c.inj_tiles);
}

// DESIGN REVIEW 2
// Injection requested while a triggering frame is in the pipeline, during
// back-to-back frames one idle cycle apart, and across k = n = 2.
void test_review_inject() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  int scenes = scene_frames(c);
  bring_up();
  SetOpts hit;
  hit.all_hit = true;
  start_case(c, e, kImageA, hit);
  set_injection(c);

  int f1 = send_frame(c.frames[0], traffic());
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), f1, c.height - 1, c.width / 4 - 1, 1);
  wait_inject();
  wait(build.latency + 300);

  int f2 = send_frame(c.frames[1], back_to_back(1));
  send_frame(c.frames[2], back_to_back(1));
  int f4 = send_frame(c.frames[3], back_to_back(1));
  wait_started(f2);
  wait(4000);
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  check(frame_number(f4) == 0,
        "the injection ended after the next pixel frame started, so its end was not seen in time");
  wait_stream();
  wait(build.latency + 300);

  hit.k = 2;
  hit.n = 2;
  write_set(c, &e, hit);
  ctrl(HBD_CTRL_APPLY);
  send_frame(c.frames[4 % scenes], traffic());
  wait_stream();
  wait(build.latency + 300);
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  send_frame(c.frames[5 % scenes], traffic());
  send_frame(c.frames[6 % scenes], traffic());
  wait_stream();
  wait(build.latency + 300);

  // a read error in the second frame's vectors aborts the injection
  uint32_t bad = kInject + 128u * (uint32_t)(c.inj_tiles + 2) + 32u;
  mem_error(bad, 16, true);
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  mem_error(bad, 16, false);
  uint32_t inj = rd(HBD_REG_INJ_STATUS);
  check(inj >> HBD_INJ_ERR_BIT & 1, "INJ_STATUS 0x%08x after a read error, ERR expected", inj);

  // refused requests: no frames, and too many tiles
  wr(HBD_REG_INJ_FRAMES, 0);
  ctrl(HBD_CTRL_INJECT);
  wr(HBD_REG_INJ_FRAMES, (uint32_t)c.inj_frames);
  wr(HBD_REG_INJ_TILES, 65);
  ctrl(HBD_CTRL_INJECT);
  wait(8);
  rd(HBD_REG_STATUS);
  rd(HBD_REG_IRQ_STATUS);
  send_frame(c.frames[7 % scenes], traffic());
  finish();
}

// DESIGN REVIEW 3
// A load command on the tuser beat of a frame with a swap pending, and
// double-bit and single-bit errors armed through ECC_INJ in each bank around
// swaps.
void test_review_store() {
  const Case &c = load_case(case_name("main256"));
  const Case &d = load_case(case_name(small_build() ? "main512" : "t128"));
  const std::vector<uint8_t> &third = d.ens[0].image;
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(frame(0), traffic());

  load(kImageB, c.ens[1].image);
  ctrl(HBD_CTRL_SWAP);
  mem_put(kImageC, third);
  wr(HBD_REG_MODEL_ADDR, kImageC);
  wr(HBD_REG_MODEL_LEN, (uint32_t)third.size());
  int f2 = send_frame(frame(1), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD), f2, 0, 0, 0);
  wait_load();
  int f3 = send_frame(frame(2), traffic());
  wait_started(f3);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(3), traffic());
  wait_stream();

  // double-bit error in the root word of tree 0, read by every tile
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, 3u << HBD_ECC_INJ_A_LSB | 20u << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_ARM) |
                          HBD_BIT(HBD_ECC_INJ_DOUBLE));
  rd(HBD_REG_ECC_INJ);
  load(kImageA, c.ens[0].image);
  rd(HBD_REG_ECC_INJ);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(4), traffic());
  send_frame(frame(5), back_to_back(1));
  wait_stream();
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);

  // single-bit error in the other bank: corrected and counted, decisions valid
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, 9u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
  load(kImageB, c.ens[1].image);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(6), traffic());
  wait_stream();
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);

  // double-bit error in a leaf word, then a clean load clears the corrupt bit
  size_t leaf = hbd_ref_word_index(build.trees, build.depth, 0, 0);
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)leaf);
  wr(HBD_REG_ECC_INJ, 1u << HBD_ECC_INJ_A_LSB | 33u << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_ARM) |
                          HBD_BIT(HBD_ECC_INJ_DOUBLE));
  load(kImageC, third);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(7), traffic());
  wait_stream();
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);
  load(kImageA, c.ens[0].image);
  rd(HBD_REG_STATUS);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(0), traffic());
  finish();
}

// SCRUBBER
// Single-bit errors armed in both banks with the scrubber walking them while
// frames are scored. Corrections never change a score, so every record is
// still compared. The model bounds CNT_ECC_CORR, because a lane can read a
// fault before or after the scrubber rewrites it.
void test_scrub() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  bring_up();
  wr(HBD_REG_ECC_INJ_WORD, 5);
  wr(HBD_REG_ECC_INJ, 11u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
  start_case(c, c.ens[0], kImageA);
  wr(HBD_REG_SCRUB_INT, 16);
  send_frame(c.frames[0], traffic());
  size_t word = hbd_ref_word_index(build.trees, 2, 1, 3);
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)word);
  wr(HBD_REG_ECC_INJ, 36u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
  load(kImageB, c.ens[1].image);
  send_frame(c.frames[1], traffic());
  wait_stream();
  ctrl(HBD_CTRL_SWAP);
  for (int j = 2; j < 5; j++) send_frame(c.frames[j % scenes], traffic());
  wait_stream();
  wr(HBD_REG_SCRUB_INT, 1);
  send_frame(c.frames[5 % scenes], traffic());
  wait_stream();
  wait_scrub_settled();
  finish();
  uint32_t corrected = rd_raw(HBD_REG_CNT_ECC_CORR);
  uint32_t uncorrectable = rd_raw(HBD_REG_CNT_ECC_UNCORR);
  uint32_t lo = 0, hi = 0;
  hbd_ref_reg_range(model(), HBD_REG_CNT_ECC_CORR, &lo, &hi);
  info("scrub: CNT_ECC_CORR %u (model range %u to %u), CNT_ECC_UNCORR %u", corrected, lo, hi,
       uncorrectable);
  check(corrected > 0 && uncorrectable == 0, "single-bit errors under scrub: %u corrected, %u uncorrectable",
        corrected, uncorrectable);
}

// DESIGN REVIEWS 7 AND 8
// Back-to-back frames with a geometry apply at the second; an apply taken by
// a frame that is then discarded, followed by two accepted frames; a HIST_CLR
// in mid-frame; a refused apply.
void test_review_geometry() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  SetOpts g1, g2;
  if (small_build()) {
    g1.tiles_x = 2;
    g1.tiles_y = 2;
    g1.grid_x0 = 64;
    g1.grid_y0 = 128;
  } else {
    g1.tile_log2 = 7;
    g1.tiles_x = 2;
    g1.tiles_y = 2;
  }
  bring_up();
  start_case(c, e, kImageA, g1);

  int f1 = send_frame(frame(0), back_to_back(1));
  int f2 = send_frame(frame(1), back_to_back(1));
  int f3 = send_frame(frame(2), back_to_back(1));
  wait_started(f1);
  write_set(c, &e, g2);
  ctrl(HBD_CTRL_APPLY);

  // apply at a discarded frame
  wait_started(f2);
  write_set(c, &e, g1);
  wait_started(f3);
  ctrl(HBD_CTRL_APPLY);
  StreamOpts cut = traffic();
  cut.short_line = 40;
  cut.short_beat = 2;
  send_frame(frame(3), cut);
  send_frame(frame(4), traffic());
  send_frame(frame(5), traffic());
  wait_stream();

  // HIST_CLR in mid-frame
  int f7 = send_frame(frame(6), traffic());
  send_frame(frame(7), traffic());
  send_frame(frame(0), traffic());
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR), f7, c.height / 2, 5, 0);
  wait_stream();

  // refused apply: nine tiles across
  SetOpts bad = g1;
  bad.tiles_x = 9;
  write_set(c, &e, bad);
  ctrl(HBD_CTRL_APPLY);
  send_frame(frame(1), traffic());
  finish();
}

// HISTORY RESET
// A HIST_CLR ahead of a frame, then the next frame after 1 to 400 idle
// cycles. The flagged frame's acceptance ends the pending reset, so only the
// first of each pair carries HIST_RESET.
void test_history() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  wait_stream();
  wait(build.latency + 300);
  int j = 1;
  for (int gap : {1, 2, 4, 8, 16, 64, 400}) {
    ctrl(HBD_CTRL_HIST_CLR);
    send_frame(c.frames[j++ % scenes], back_to_back(gap));
    send_frame(c.frames[j++ % scenes], traffic());
    wait_stream();
    wait(build.latency + 300);
  }
  finish();
}

// RECORDER
// Every tile at T = 64 with 8 tiles across, 50 % wready and slow responses.
void test_recorder_t64() {
  const Case &c = load_case(case_name(small_build() ? "main512" : "t64w"));
  BusConfig b;
  b.aw = 0.5;
  b.w = 0.5;
  b.wr_lat_min = 20;
  b.wr_lat_max = 60;
  bus(b);
  bring_up();
  onnx_register(c.ens[0]);
  start_case(c, c.ens[0], kImageA);
  // the first frame carries the history reset and stands apart from the rest
  send_frame(c.frames[0], back_to_back(2 * (int)build.latency));
  for (size_t j = 1; j < c.frames.size(); j++) send_frame(c.frames[j], back_to_back(2));
  finish();
  uint32_t overflow = rd(HBD_REG_CNT_REC_OVERFLOW);
  check(overflow == 0, "%u records dropped as overflow at T = 64, 8 tiles across", overflow);
}

// Ring overflow with software away, then a reader that frees slots only
// while no record is being made.
void test_recorder_overflow() {
  const Case &c = load_case(case_name("main256"));
  bring_up(0);
  ring_setup(kRing, 8);
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  send_frame(c.frames[1], traffic());
  wait_stream();
  wait(build.latency + 300);
  drain(200000);
  uint32_t overflow = rd(HBD_REG_CNT_REC_OVERFLOW);
  check(overflow > 0, "ring of 8 slots never overflowed");
  rd(HBD_REG_RING_WR);
  rd(HBD_REG_STATUS);
  ring_reader(200);
  wait(2000);
  send_frame(c.frames[2], traffic());
  finish();
}

// Write errors: the failed slot is rewritten by the next record.
void test_recorder_error() {
  const Case &c = load_case(case_name("main256"));
  bring_up(32);
  for (uint64_t n : {3, 10, 11, 20, 31}) fail_write(n);
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  send_frame(c.frames[1], traffic());
  finish();
  check(rd(HBD_REG_CNT_REC_FAILED) == 5, "five write errors injected");
}

// MODEL STORE
// Every broken image, a read error in the header and in the body, a wrong
// length and a load refused while busy; the live model keeps scoring.
void test_store_errors() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  int n = 1;
  // the cause each failure must report, in the order the specification checks
  auto expect_cause = [](const char *what, int cause) {
    uint32_t st = rd(HBD_REG_LOAD_STATUS);
    check((int)(st & 0xF) == cause, "%s: LOAD_STATUS cause %u, expected %d", what, st & 0xF, cause);
  };
  for (const auto &b : c.broken) {
    load(kImageB, b.second.first);
    expect_cause(("broken image " + b.first).c_str(), b.second.second);
    send_frame(c.frames[n++ % scenes], traffic());
  }

  const std::vector<uint8_t> &good = c.ens[1].image;
  load(kImageB, good, (uint32_t)good.size() + 16);
  expect_cause("MODEL_LEN 16 bytes long", 4);
  mem_error(kImageB + 16 * 37, 16, true);
  load(kImageB, good);
  expect_cause("read error on a body beat", 6);
  mem_error(kImageB + 16 * 37, 16, false);
  mem_error(kImageB, 16, true);
  load(kImageB, good);
  expect_cause("read error on the first header beat", 6);
  mem_error(kImageB, 16, false);
  send_frame(c.frames[n++ % scenes], traffic());

  start_load(kImageB, good);
  wait(20);
  ctrl(HBD_CTRL_LOAD);
  wait(8);
  expect_cause("load command while a load runs", 7);
  wait_load();
  ctrl(HBD_CTRL_SWAP);
  send_frame(c.frames[n++ % scenes], traffic());
  finish();
}

// Load and swap with long blanking, then further loads that must complete;
// a single-band frame whose tile leaves after the next start of frame, with a
// swap and a load at that start.
void test_store_blanking() {
  const Case &c = load_case(case_name("main256"));
  const Case &d = load_case(case_name(small_build() ? "main512" : "t128"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(frame(0), traffic());
  send_idle(30000);
  wait_stream();
  load(kImageB, c.ens[1].image);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(1), traffic());
  send_idle(30000);
  wait_stream();
  load(kImageC, d.ens[0].image);

  // one tile at the bottom right, so its token leaves after the last beat;
  // applied here so that the two frames below carry no history reset
  long t = 1L << c.set.at("tile_log2");
  SetOpts one;
  one.tiles_x = 1;
  one.tiles_y = 1;
  one.grid_x0 = c.width - t;
  one.grid_y0 = c.height - t;
  write_set(c, &c.ens[0], one);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
  send_frame(frame(2), traffic());
  send_frame(frame(6), traffic());
  wait_stream();

  load(kImageB, c.ens[1].image);
  mem_put(kImageA, c.ens[0].image);
  wr(HBD_REG_MODEL_ADDR, kImageA);
  wr(HBD_REG_MODEL_LEN, (uint32_t)c.ens[0].image.size());
  int f4 = send_frame(frame(3), back_to_back(1));
  int f5 = send_frame(frame(4), back_to_back(1));
  wait_started(f4);
  ctrl(HBD_CTRL_SWAP);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD), f5, 0, 0, 0);
  wait_load();
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(5), traffic());
  finish();
}

// RATE AND LATENCY
// Frames back to back with no idle cycle, at two sizes and under two models,
// every one triggering: tready high throughout, every frame accepted, every
// trigger on its exact cycle.
void test_rate() {
  const Case &c = load_case(case_name("main256"));
  const Case &d = load_case(case_name(small_build() ? "main512" : "t128"));
  uint32_t build1 = rd(HBD_REG_BUILD1);
  uint32_t latency = build1 >> 16;
  info("FIGURE latency L = %u cycles (BUILD1)", latency);
  check(latency == build.latency, "BUILD1 gives L = %u, the model %u", latency, build.latency);
  // The 600-cycle target is the default build's.
  if (build.tile_max == 512) check(latency <= 600, "L = %u above the 600-cycle target", latency);

  bring_up();
  SetOpts s;
  s.all_hit = true;
  s.rmode = 1;
  s.twidth = 1;
  start_case(c, c.ens[0], kImageA, s);
  // the first frame carries the history reset and stands apart from the run
  int frames = 1;
  int last = send_frame(c.frames[0], back_to_back(2 * (int)build.latency));
  for (int j = 1; j < 6; j++, frames++) last = send_frame(c.frames[(size_t)j], back_to_back(0));
  load(kImageB, d.ens[0].image);
  SetOpts s2 = s;
  s2.twidth = 255;
  s2.width = d.width;
  s2.height = d.height;
  write_set(c, &d.ens[0], s2);
  wait_started(last);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
  for (size_t j = 0; j < d.frames.size(); j++, frames++) last = send_frame(d.frames[j], back_to_back(0));
  uint64_t beats0 = beats_transferred();
  uint64_t start_edge = 0;
  wait_for([&start_edge, beats0] {
    if (!start_edge && beats_transferred() > beats0) start_edge = now();
    return stream_idle();
  }, 40000000, "the stream");
  uint64_t beats = beats_transferred() - beats0;
  uint64_t cycles = last_beat_edge(last) - start_edge + 1;
  info("FIGURE sustained input: %llu beats (%llu pixels) in %llu cycles, tready low in %llu cycles",
       (unsigned long long)beats, (unsigned long long)(4 * beats), (unsigned long long)cycles,
       (unsigned long long)tready_low_cycles());
  finish();
  uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
  check((int)accepted == frames, "CNT_ACCEPTED %u after %d frames at full rate", accepted, frames);
  info("FIGURE triggers on their exact cycle e0 + L: %llu of %llu expected, %d frames",
       (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected(), frames);
}

// FULL FRAMES (nightly)
void test_full4k() {
  if (small_build()) {
    check(false, "the 4096x4096 test runs on the default build");
    return;
  }
  main_path({"top_default_4k"}, false);
}

struct Registrar {
  Registrar() {
    register_test("smoke", 2000000, test_smoke);
    register_test("main", 12000000, test_main);
    register_test("accuracy", 4000000, test_accuracy);
    register_test("stress", 4000000, test_stress);
    register_test("case", 100000000, test_case);
    register_test("reset", 3000000, test_reset);
    register_test("corners", 3000000, test_corners);
    register_test("glitch", 3000000, test_glitch);
    register_test("review_empty", 3000000, test_review_empty);
    register_test("review_inject", 3000000, test_review_inject);
    register_test("review_store", 4000000, test_review_store);
    register_test("review_geometry", 4000000, test_review_geometry);
    register_test("history", 4000000, test_history);
    register_test("scrub", 3000000, test_scrub);
    register_test("recorder_t64", 3000000, test_recorder_t64);
    register_test("recorder_overflow", 2000000, test_recorder_overflow);
    register_test("recorder_error", 2000000, test_recorder_error);
    register_test("store_errors", 4000000, test_store_errors);
    register_test("store_blanking", 3000000, test_store_blanking);
    register_test("rate", 4000000, test_rate);
    register_test("full4k", 20000000, test_full4k);
    register_test("review_inject_discard", 4000000, test_review_inject_discard);
    register_test("review_no_model", 4000000, test_review_no_model);
    register_test("review_hist_pending", 4000000, test_review_hist_pending);
    register_test("review_inject_decision", 3000000, test_review_inject_decision);
    register_test("review_ready_corrupt", 4000000, test_review_ready_corrupt);
    register_test("review_store_rules", 3000000, test_review_store_rules);
    register_test("review_inject_error", 3000000, test_review_inject_error);
    register_test("review_scrub_rate", 3000000, test_review_scrub_rate);
    register_test("records_hold", 3000000, tb_records::test_records_hold);
    register_test("records_release", 3000000, tb_records::test_records_release);
    register_test("spec_registers", 1000000, test_spec_registers);
    register_test("spec_apply", 2000000, test_spec_apply);
    register_test("spec_persist", 3000000, test_spec_persist);
    register_test("spec_ring", 3000000, test_spec_ring);
    register_test("spec_clear_edge", 1000000, test_spec_clear_edge);
    register_test("spec_pixels", 3000000, test_spec_pixels);
    register_test("spec_inject", 3000000, test_spec_inject);
    register_test("spec_meet", 4000000, test_spec_meet);
    register_test("inject_refused", 3000000, test_inject_refused);
    register_test("reset_release", 2000000, test_reset_release);
    register_test("edge_swap", 2000000, test_edge_swap);
    register_test("edge_swap_again", 2000000, test_edge_swap_again);
    register_test("edge_ring_config", 2000000, test_edge_ring_config);
    register_test("edge_status_commands", 2000000, test_edge_status_commands);
    register_test("edge_trigger", 2000000, test_edge_trigger);
    register_test("edge_counters", 2000000, test_edge_counters);
    register_test("edge_irq_beats", 2000000, test_edge_irq_beats);
    register_test("reset_edges", 2000000, test_reset_edges);
    register_test("port_pprot", 6000000, test_port_pprot);
    register_test("port_axi", 8000000, test_port_axi);
    register_test("rules_load_order", 4000000, tb_rules::test_rules_load_order);
    register_test("rules_winner_tie", 2000000, tb_rules::test_rules_winner_tie);
    register_test("rules_dlog_clamp", 2000000, tb_rules::test_rules_dlog_clamp);
    register_test("rules_reset_set", 2000000, tb_rules::test_rules_reset_set);
    register_test("rules_ring_rd", 3000000, tb_rules::test_rules_ring_rd);
    register_test("rules_inject_edge", 3000000, tb_rules::test_rules_inject_edge);
    register_test("rules_inject_handover", 2000000, tb_rules::test_rules_inject_handover);
    register_test("rules_ready_find", 8000000, tb_rules::test_rules_ready_find);
    register_test("rules2_read_edge", 2000000, tb_rules2::test_rules2_read_edge);
    register_test("rules2_apply_inject", 3000000, tb_rules2::test_rules2_apply_inject);
    register_test("rules2_ctrl_bits", 4000000, tb_rules2::test_rules2_ctrl_bits);
    register_test("rules2_status_behind", 3000000, tb_rules2::test_rules2_status_behind);
    register_test("rules2_load_busy", 6000000, tb_rules2::test_rules2_load_busy);
    register_test("rules2_write_response", 4000000, tb_rules2::test_rules2_write_response);
    register_test("rules2_frame_length", 3000000, tb_rules2::test_rules2_frame_length);
    register_test("errors_load_read", 8000000, tb_errors::test_errors_load_read);
    register_test("errors_inject_read", 8000000, tb_errors::test_errors_inject_read);
    register_test("errors_write", 6000000, tb_errors::test_errors_write);
    register_test("errors_stream", 4000000, tb_errors::test_errors_stream);
    register_test("errors_registers", 2000000, tb_errors::test_errors_registers);
    register_test("errors_image", 8000000, tb_errors::test_errors_image);
    register_test("errors_ecc", 4000000, tb_errors::test_errors_ecc);
    register_test("errors_reset", 4000000, tb_errors::test_errors_reset);
  }
} registrar;

}  // namespace
