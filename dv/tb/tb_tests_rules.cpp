#include <cmath>
#include <cstdint>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

using namespace tb;

namespace tb_rules {

namespace {

// MEMORY MAP
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;
const int kFeatMax = (1 << 23) - 1;
const int kFeatMin = -(1 << 23);

// SOFTWARE STEPS
void bring_up(uint32_t ring_slots = kRingSlots) {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00020000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000005u);
  ctrl(HBD_CTRL_TS_LOAD);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  if (ring_slots) {
    ring_setup(kRing, ring_slots);
    ring_reader(300);
  }
}

void wait_load() {
  uint64_t start = now();
  wait(16);
  while (rd_raw(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_LOAD_BUSY)) {
    if (now() - start > 600000) {
      check(false, "load still busy after %llu cycles", (unsigned long long)(now() - start));
      return;
    }
    wait(32);
  }
  hbd_ref_load_done(model(), last_access_edge());
  rd(HBD_REG_STATUS);
  rd(HBD_REG_LOAD_STATUS);
}

void load(uint32_t addr, const std::vector<uint8_t> &image, uint32_t len = 0) {
  mem_put(addr, image);
  wr(HBD_REG_MODEL_ADDR, addr);
  wr(HBD_REG_MODEL_LEN, len ? len : (uint32_t)image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
}

StreamOpts traffic() {
  StreamOpts o;
  o.p_idle = 0.05;
  o.line_gap = rand_range(0, 6);
  o.after = rand_range(20, 400);
  return o;
}

StreamOpts back_to_back(int idle) {
  StreamOpts o;
  o.after = idle;
  return o;
}

void settle() {
  wait_stream();
  wait(build.latency + 300);
}

bool small_build() { return build.tile_max == 64; }

std::string case_name(const std::string &suffix) {
  return std::string(small_build() ? "top_small_" : "top_default_") + suffix;
}

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
int rec_tile(const Record &r) { return (int)((r.w[0] >> 16) & 0x3F); }
int rec_class(const Record &r) { return (int)((r.w[0] >> 24) & 3); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }

void wait_started(int tag) {
  wait_for([tag] { return frame_number(tag) != 0; }, 20000000, "a frame to start");
}

void closing_checks() {
  settle();
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  static const uint32_t regs[] = {HBD_REG_STATUS,     HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM,  HBD_REG_MODEL_ID0,
                                  HBD_REG_MODEL_ID1,  HBD_REG_RING_WR,    HBD_REG_REC_INFLIGHT};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
}

// MODEL IMAGES
uint32_t word_at(const std::vector<uint8_t> &b, size_t at) {
  return (uint32_t)b[at] | (uint32_t)b[at + 1] << 8 | (uint32_t)b[at + 2] << 16 | (uint32_t)b[at + 3] << 24;
}

void put_word(std::vector<uint8_t> &b, size_t at, uint32_t w) {
  for (int i = 0; i < 4; i++) b[at + (size_t)i] = (uint8_t)(w >> (8 * i));
}

void seal(std::vector<uint8_t> &image) {
  put_word(image, image.size() - 16, hbd_ref_crc32(image.data(), image.size() - 16));
}

// A model whose every node goes left (threshold 2^23 - 1) and whose every
// leaf is zero, with header fields to fill in.
struct Model {
  std::vector<uint32_t> body;
  uint32_t id = 0;
  int classes = 1;
  int32_t base[4] = {0, 0, 0, 0};

  Model() {
    body.resize((size_t)build.trees * (((size_t)2 << build.depth) - 1));
    for (int d = 0; d < build.depth; d++)
      for (int n = 0; n < (1 << d); n++)
        for (int t = 0; t < build.trees; t++) node(d, n, t, 0, kFeatMax);
  }
  void node(int level, int n, int tree, int feature, int32_t threshold) {
    body[hbd_ref_word_index(build.trees, level, n, tree)] =
        (uint32_t)feature | ((uint32_t)threshold & 0xFFFFFFu) << 5;
  }
  void leaf(int n, int tree, int value, int cls) {
    body[hbd_ref_word_index(build.trees, build.depth, n, tree)] =
        ((uint32_t)value & 0xFFFFu) | (uint32_t)cls << 16;
  }
  // A tree whose root alone decides: right when the feature is above the
  // threshold, every deeper node going left.
  void stump(int tree, int feature, int32_t threshold, int right, int cls) {
    node(0, 0, tree, feature, threshold);
    leaf(0, tree, 0, cls);
    leaf(1 << (build.depth - 1), tree, right, cls);
  }
  std::vector<uint8_t> image() const {
    std::vector<uint8_t> out(hbd_ref_image_bytes(build.trees, build.depth), 0);
    const uint32_t head[10] = {0x4D444248u, 1u, (uint32_t)build.trees, (uint32_t)build.depth,
                               (uint32_t)classes, id, (uint32_t)base[0], (uint32_t)base[1],
                               (uint32_t)base[2], (uint32_t)base[3]};
    for (size_t i = 0; i < 10; i++) put_word(out, 4 * i, head[i]);
    for (size_t i = 0; i < body.size(); i++) put_word(out, 64 + 4 * i, body[i]);
    seal(out);
    return out;
  }
};

// FRAMES
// A frame of the reset geometry (256 x 256, 4 x 4 tiles of 64) whose tiles
// hold the given flux, as full-scale pixels and one remainder pixel placed
// from the tile's top-left corner.
const int kSide = 256;
const int kTile = 64;

FramePtr flux_frame(const std::vector<uint64_t> &flux) {
  auto f = std::make_shared<Frame>();
  f->w = kSide;
  f->h = kSide;
  f->pix.assign((size_t)kSide * kSide, 0);
  const uint64_t full = (1u << build.pixel_w) - 1u;
  for (size_t t = 0; t < flux.size(); t++) {
    int x0 = (int)(t % 4) * kTile, y0 = (int)(t / 4) * kTile;
    uint64_t left = flux[t];
    for (int i = 0; left > 0; i++) {
      uint64_t v = left < full ? left : full;
      int x = x0 + i % kTile, y = y0 + i / kTile;
      f->pix[(size_t)y * kSide + (size_t)x] = (uint16_t)v;
      left -= v;
    }
  }
  return f;
}

// A frame whose tile t holds a single pixel of value peak[t].
FramePtr peak_frame(const std::vector<int> &peak) {
  auto f = std::make_shared<Frame>();
  f->w = kSide;
  f->h = kSide;
  f->pix.assign((size_t)kSide * kSide, 0);
  for (size_t t = 0; t < peak.size(); t++) {
    int x = (int)(t % 4) * kTile + 21 + (int)t, y = (int)(t / 4) * kTile + 40 - (int)t;
    f->pix[(size_t)y * kSide + (size_t)x] = (uint16_t)peak[t];
  }
  return f;
}

// SMALL FRAMES
// 128 x 64 pixels in two tiles of 64, one band, for tests that time events
// against a frame's last beat.
const int kSmallW = 128;
const int kSmallH = 64;

void small_set(int record_mode) {
  wr(HBD_REG_FRAME_W, kSmallW);
  wr(HBD_REG_FRAME_H, kSmallH);
  wr(HBD_REG_TILE_LOG2, 6);
  wr(HBD_REG_GRID_X0, 0);
  wr(HBD_REG_GRID_Y0, 0);
  wr(HBD_REG_TILES_X, 2);
  wr(HBD_REG_TILES_Y, 1);
  wr(HBD_REG_RECORD_MODE, (uint32_t)record_mode);
}

FramePtr crop(const FramePtr &f, int w, int h) {
  auto out = std::make_shared<Frame>();
  out->w = w;
  out->h = h;
  out->pix.resize((size_t)w * (size_t)h);
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) out->pix[(size_t)y * (size_t)w + (size_t)x] = f->pix[(size_t)y * (size_t)f->w + (size_t)x];
  return out;
}

// Every channel ready and fixed latencies, so that internal events come at
// the same edge each time the same stimulus is repeated.
BusConfig steady_bus(int rd_latency) {
  BusConfig b;
  b.ar = b.r = b.aw = b.w = 1.0;
  b.rd_lat_min = b.rd_lat_max = rd_latency;
  b.wr_lat_min = b.wr_lat_max = 3;
  return b;
}

// TIMING SEEN THROUGH APB
// A read issued by a fiber at edge t completes at edge t + 2 when the bus is
// idle. It shows every update made at an edge up to t + 1 - lag. The lag is
// measured on a stray beat, whose CNT_STRAY count edge is two edges after it.
int read_lag() {
  for (int lag = 0; lag < 2; lag++) {
    uint32_t before = rd_raw(HBD_REG_CNT_STRAY);
    int tag = send_beats({Beat()}, back_to_back(0));
    wait_for([tag] { return last_beat_edge(tag) != 0; }, 1000, "a stray beat");
    uint64_t count_edge = last_beat_edge(tag) + 2;
    uint64_t target = count_edge + 1 + (uint64_t)lag;
    if (target < now() + 2) {
      check(false, "read for the lag measurement cannot complete at edge %llu", (unsigned long long)target);
      return 0;
    }
    wait(target - 2 - now());
    uint32_t v = rd_raw(HBD_REG_CNT_STRAY);
    check(last_access_edge() == target, "read completed at edge %llu, %llu planned",
          (unsigned long long)last_access_edge(), (unsigned long long)target);
    if (v == before + 1) {
      info("register reads show updates made up to %d edges before the read's completing edge", lag + 1);
      return lag;
    }
    wait(8);
  }
  check(false, "a stray beat not seen in CNT_STRAY two edges after its count edge");
  return 1;
}

// Completion edge of the first read of addr, issued every two edges from
// phase edges on, whose value satisfies done.
uint64_t poll_until(uint32_t addr, const std::function<bool(uint32_t)> &done, int phase, uint64_t timeout) {
  uint64_t start = now();
  if (phase) wait((uint64_t)phase);
  for (;;) {
    uint32_t v = rd_raw(addr);
    if (done(v)) return last_access_edge();
    if (now() - start > timeout) {
      check(false, "register 0x%03x not as awaited after %llu cycles", addr, (unsigned long long)timeout);
      return last_access_edge();
    }
  }
}

void wait_until(uint64_t edge) {
  if (edge > now()) wait(edge - now());
}

// Waits for the edge that transfers the last of beats beats counted from
// base, and returns it.
uint64_t wait_beats(uint64_t base, int beats) {
  wait_for([base, beats] { return beats_transferred() >= base + (uint64_t)beats; }, 200000, "a frame's beats");
  return now();
}

// Polls until INJ_ACTIVE has been seen set and then clear, and tells the
// model at the read that saw it clear.
uint64_t wait_injection(int phase) {
  const uint32_t active = HBD_BIT(HBD_STAT_INJ_ACTIVE);
  poll_until(HBD_REG_STATUS, [active](uint32_t v) { return (v & active) != 0; }, 0, 200000);
  uint64_t at = poll_until(HBD_REG_STATUS, [active](uint32_t v) { return !(v & active); }, phase, 400000);
  hbd_ref_inject_done(model(), at);
  return at;
}

}  // namespace

// LOAD CAUSES IN READ ORDER
// Images that break several load rules at once, with read errors placed on
// header, body and last beats. Each must report the first failure in the
// order the image is read: the length at the command, a read error on a
// header beat, the header checks 1 to 3, a read error on a later beat, then
// the CRC. Every failure leaves the target bank EMPTY with LOAD_STATUS,
// CNT_LOADS_ERR and IRQ_LOAD_ERR set and the LIVE bank scoring.
void test_rules_load_order() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &live = c.ens[0];
  const std::vector<uint8_t> &good = c.ens[1].image;
  const size_t size = good.size();
  const uint32_t header_beat = 16;
  const uint32_t body_beat = 64 + 16 * 37;
  const uint32_t last_beat = (uint32_t)size - 16;
  bring_up();
  load(kImageA, live.image);
  wr(HBD_REG_FRAME_W, (uint32_t)c.width);
  wr(HBD_REG_FRAME_H, (uint32_t)c.height);
  wr(HBD_REG_RECORD_MODE, 2);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
  send_frame(c.frames[0], traffic());
  settle();
  check(rd(HBD_REG_MODEL_ID0) == live.model_id, "bank 0 not LIVE with model %u", live.model_id);

  enum { KEEP_CRC, FIX_CRC };
  struct Trial {
    const char *what;
    std::vector<std::pair<int, uint32_t>> header;  // word and value
    int crc;
    bool crc_flip;
    bool upper;                                    // a bit above the CRC in the last beat
    std::vector<uint32_t> errors;                  // beats answered with SLVERR
    int length;                                    // bytes added to MODEL_LEN
    int cause;
  };
  const uint32_t trees2 = (uint32_t)build.trees * 2;
  const uint32_t depth1 = (uint32_t)build.depth + 1;
  const std::vector<Trial> trials = {
      {"bad magic and bad CRC", {{0, 0x4D444249u}}, KEEP_CRC, false, false, {}, 0, 1},
      {"bad format and wrong trees", {{1, 2}, {2, trees2}}, FIX_CRC, false, false, {}, 0, 1},
      {"bad magic, depth, classes, base and CRC",
       {{0, 0}, {3, depth1}, {4, 0}, {7, 0x01000000u}}, KEEP_CRC, false, false, {}, 0, 1},
      {"wrong trees and classes 5", {{2, trees2}, {4, 5}}, FIX_CRC, false, false, {}, 0, 2},
      {"wrong depth and a bad base word", {{3, depth1}, {9, 0x00800000u}}, FIX_CRC, false, false, {}, 0, 2},
      {"classes 0 and bad CRC", {{4, 0}}, KEEP_CRC, false, false, {}, 0, 3},
      {"bad base word and a bit above the CRC", {{6, 0xFF7FFFFFu}}, FIX_CRC, false, true, {}, 0, 3},
      {"read error on header beat 0 and bad magic", {{0, 0}}, KEEP_CRC, false, false, {0}, 0, 6},
      {"read error on header beat 0 and a bad base word in beat 2", {{8, 0x00900000u}}, FIX_CRC, false, false,
       {0}, 0, 6},
      {"read error on header beat 1 and bad magic", {{0, 0}}, KEEP_CRC, false, false, {header_beat}, 0, 6},
      {"read error on header beat 2 and classes 5", {{4, 5}}, FIX_CRC, false, false, {2 * header_beat}, 0, 6},
      {"read error on header beat 3 and wrong trees and CRC", {{2, trees2}}, KEEP_CRC, false, false,
       {3 * header_beat}, 0, 6},
      {"read error on a body beat and bad magic", {{0, 0x4D444248u ^ 0x100u}}, FIX_CRC, false, false,
       {body_beat}, 0, 1},
      {"read error on a body beat and classes 5", {{4, 5}}, KEEP_CRC, false, false, {body_beat}, 0, 3},
      {"read error on a body beat and bad CRC", {}, FIX_CRC, true, false, {body_beat}, 0, 6},
      {"read error on the last beat and bad CRC", {}, FIX_CRC, true, false, {last_beat}, 0, 6},
      {"read error on a body beat and a bit above the CRC", {}, FIX_CRC, false, true, {body_beat}, 0, 6},
      {"read errors on header beat 2 and a body beat", {}, FIX_CRC, false, false, {2 * header_beat, body_beat},
       0, 6},
      {"bad CRC and a bit above it", {}, FIX_CRC, true, true, {}, 0, 5},
      {"MODEL_LEN 16 long, bad magic and a header read error", {{0, 0}}, KEEP_CRC, false, false, {0}, 16, 4},
      {"MODEL_LEN 16 short and bad CRC", {}, FIX_CRC, true, false, {}, -16, 4},
  };

  int n = 1;
  uint32_t errors = rd(HBD_REG_CNT_LOADS_ERR);
  const uint32_t ok = rd(HBD_REG_CNT_LOADS_OK);
  for (const auto &t : trials) {
    std::vector<uint8_t> image = good;
    for (const auto &h : t.header) put_word(image, 4 * (size_t)h.first, h.second);
    if (t.crc == FIX_CRC) seal(image);
    if (t.crc_flip) image[size - 16] ^= 0x01;
    if (t.upper) image[size - 16 + 7] |= 0x20;
    for (uint32_t e : t.errors) mem_error(kImageB + e, 16, true);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_LOAD_ERR) | HBD_BIT(HBD_IRQ_LOAD_DONE));
    load(kImageB, image, (uint32_t)((int)size + t.length));
    for (uint32_t e : t.errors) mem_error(kImageB + e, 16, false);
    errors++;

    uint32_t status = rd(HBD_REG_LOAD_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t banks = rd(HBD_REG_STATUS);
    check((status & 0xF) == (uint32_t)t.cause, "%s: LOAD_STATUS cause %u, %d expected", t.what, status & 0xF,
          t.cause);
    check((status >> HBD_LOAD_BANK_BIT & 1) == 1, "%s: LOAD_STATUS names bank %u, bank 1 expected", t.what,
          status >> HBD_LOAD_BANK_BIT & 1);
    check(rd(HBD_REG_CNT_LOADS_ERR) == errors && rd(HBD_REG_CNT_LOADS_OK) == ok,
          "%s: CNT_LOADS_ERR or CNT_LOADS_OK off", t.what);
    check((irq & HBD_BIT(HBD_IRQ_LOAD_ERR)) && !(irq & HBD_BIT(HBD_IRQ_LOAD_DONE)),
          "%s: IRQ_STATUS 0x%04x, LOAD_ERR alone expected", t.what, irq);
    check((banks >> HBD_STAT_BANK0_LSB & 7) == 3 && (banks >> HBD_STAT_BANK1_LSB & 7) == 0,
          "%s: STATUS 0x%08x, bank 0 LIVE and bank 1 EMPTY expected", t.what, banks);
    check(rd(HBD_REG_MODEL_ID1) == 0, "%s: MODEL_ID1 not 0", t.what);
    send_frame(c.frames[(size_t)n++ % c.frames.size()], back_to_back(200));
  }

  // a command refused while a failing load runs reports cause 7, then the
  // running load reports its own cause
  std::vector<uint8_t> image = good;
  put_word(image, 8, trees2);
  seal(image);
  mem_put(kImageB, image);
  wr(HBD_REG_MODEL_ADDR, kImageB);
  wr(HBD_REG_MODEL_LEN, (uint32_t)size);
  ctrl(HBD_CTRL_LOAD);
  ctrl(HBD_CTRL_LOAD);
  wait(8);
  uint32_t refused = rd(HBD_REG_LOAD_STATUS);
  check((refused & 0xF) == 7, "load command during a load: cause %u, 7 expected", refused & 0xF);
  wait_load();
  uint32_t status = rd(HBD_REG_LOAD_STATUS);
  check((status & 0xF) == 2, "failing load after a refused command: cause %u, 2 expected", status & 0xF);
  check(rd(HBD_REG_CNT_LOADS_ERR) == errors + 2, "refused command and failed load not both counted");

  // the good image still loads and swaps in
  load(kImageB, good);
  ctrl(HBD_CTRL_SWAP);
  send_frame(c.frames[(size_t)n % c.frames.size()], traffic());
  closing_checks();
  check(rd(HBD_REG_MODEL_ID1) == c.ens[1].model_id, "good image not LIVE after the failed loads");
}

// FRAME WINNER TIES
// Three stumps on PEAK give a tile class 0 with score 1,000 when its peak
// lies in (100, 2000], class 1 with score 1,000 above 2,000 and a tie of
// both classes at 0 below. Frames place the tying tiles in one band, across
// bands and in every tile, so the frame's winner must be the lowest tied
// tile index whatever its class, and the tile winner the lower class.
void test_rules_winner_tie() {
  Model m;
  m.id = 0x7131E;
  m.classes = 2;
  m.stump(0, 16, 100, 1000, 0);
  m.stump(1, 16, 2000, 1000, 1);
  m.stump(2, 16, 2000, -1000, 0);
  const std::vector<uint8_t> image = m.image();
  bring_up();
  load(kImageA, image);
  wr(HBD_REG_RECORD_MODE, 2);
  for (uint32_t i = 0; i < 4; i++) wr(HBD_REG_CLASS_THR0 + 4u * i, 0);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));

  const int dim = 50, mid = 700, high = 3000;
  struct Step {
    const char *what;
    std::vector<int> peak;
    int winner;
    int cls;
  };
  std::vector<Step> steps;
  auto peaks = [dim](std::vector<std::pair<int, int>> set) {
    std::vector<int> p(16, dim);
    for (auto &s : set) p[(size_t)s.first] = s.second;
    return p;
  };
  steps.push_back({"tiles 5 and 9 tie", peaks({{5, mid}, {9, high}}), 5, 0});
  steps.push_back({"tiles 2 and 13 tie", peaks({{2, high}, {13, mid + 300}}), 2, 1});
  steps.push_back({"tiles 6, 7 and 11 tie", peaks({{6, mid}, {7, mid + 1}, {11, high}}), 6, 0});
  steps.push_back({"every tile ties", peaks({}), 0, 0});
  steps.push_back({"tile 15 alone", peaks({{15, mid}}), 15, 0});
  steps.push_back({"tiles 3 and 4 across a band edge", peaks({{4, high}, {3, high + 900}}), 3, 1});
  steps.push_back({"tiles 14 and 15 tie", peaks({{14, 2000}, {15, 101}}), 14, 0});

  struct Seen {
    uint32_t frame = 0;
    int winner = -1, cls = -1;
    int frame_records = 0, tile_records = 0;
    std::vector<int> peak;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen](const Record &r) {
    if (!r.okay || r.w[1] != seen->frame) return;
    if (rec_type(r) == 2) {
      seen->frame_records++;
      seen->winner = rec_tile(r);
      seen->cls = rec_class(r);
      return;
    }
    seen->tile_records++;
    int t = rec_tile(r);
    int p = seen->peak[(size_t)t];
    int cls = p > 2000 ? 1 : 0;
    int32_t s0 = p > 100 && p <= 2000 ? 1000 : 0, s1 = p > 2000 ? 1000 : 0;
    check(rec_class(r) == cls && (int32_t)r.w[8] == s0 && (int32_t)r.w[9] == s1,
          "frame %u tile %d (peak %d): class %d, scores %d %d, expected class %d, scores %d %d", r.w[1], t, p,
          rec_class(r), (int32_t)r.w[8], (int32_t)r.w[9], cls, s0, s1);
  });

  for (const auto &s : steps) {
    seen->frame = 0;
    seen->winner = seen->cls = -1;
    seen->frame_records = seen->tile_records = 0;
    seen->peak = s.peak;
    int tag = send_frame(peak_frame(s.peak), back_to_back(300));
    wait_started(tag);
    seen->frame = frame_number(tag);
    settle();
    drain(200000);
    check(seen->frame_records == 1 && seen->tile_records == 16, "%s: %d frame and %d tile records", s.what,
          seen->frame_records, seen->tile_records);
    check(seen->winner == s.winner && seen->cls == s.cls, "%s: frame winner tile %d class %d, tile %d class %d expected",
          s.what, seen->winner, seen->cls, s.winner, s.cls);
  }
  closing_checks();
}

// DLOGFLUX AND DLOGMIN SATURATION
// Three accepted frames with the tiles' flux stepping by factors above,
// exactly at and just below 256 (and its inverse) between frames, and the
// third frame also against the smaller of two earlier fluxes. Each result
// is checked against log2 N - log2 N_ref rounded at F = 20 and clamped to
// [-8, 8 - 2^-20], and every record is compared with the model.
void test_rules_dlog_clamp() {
  const uint64_t big = 64ull * ((1u << build.pixel_w) - 1u);
  const std::vector<std::vector<uint64_t>> flux = {
      {1, 1, 1, 256, 257, big, 1, 300, 2, 1000, 1000, 5, 1024, 3, 1, 0},
      {257, 256, 255, 1, 1, 1, big, 70000, 600, 1000, 4, 1285, 4, 768, 1, 300},
      {257, 1, 300, 2, 1000, 1, 1, 1, 1, 3, 1, 1285, 4, 770, 1, 1},
  };
  Model m;
  m.id = 0xD106;
  m.stump(0, 18, 0, 100, 0);
  bring_up();
  load(kImageA, m.image());
  wr(HBD_REG_RECORD_MODE, 2);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));

  // expected value of one feature by the rule, with its default flag
  struct Want {
    int32_t value;
    bool flag;
    double exact;  // LSB units, before rounding and clamp
  };
  auto rule = [](uint64_t now_flux, const std::vector<uint64_t> &refs) {
    if (now_flux == 0 || refs.empty()) return Want{0, true, 0.0};
    uint64_t ref = refs[0];
    if (ref == 0) return Want{0, true, 0.0};
    long double v = (std::log2((long double)now_flux) - std::log2((long double)ref)) * 1048576.0L;
    long double r = std::nearbyint(v);
    int32_t x = r > kFeatMax ? kFeatMax : r < kFeatMin ? kFeatMin : (int32_t)r;
    return Want{x, false, (double)v};
  };

  struct Seen {
    uint32_t frame = 0;
    int index = 0;
    int records = 0;
    int saturated = 0;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen, &flux, rule](const Record &r) {
    if (!r.okay || rec_type(r) != 1 || r.w[1] != seen->frame) return;
    seen->records++;
    int t = rec_tile(r);
    int j = seen->index;
    uint64_t n = flux[(size_t)j][(size_t)t];
    std::vector<uint64_t> prev, low;
    if (j > 0) prev.push_back(flux[(size_t)j - 1][(size_t)t]);
    uint64_t min = 0;
    for (int i = 0; i < j; i++) {
      uint64_t f = flux[(size_t)i][(size_t)t];
      if (f && (!min || f < min)) min = f;
    }
    if (min) low.push_back(min);
    const Want want[2] = {rule(n, prev), rule(n, low)};
    for (int k = 0; k < 2; k++) {
      int slot = 18 + k;
      int32_t got = (int32_t)r.w[16 + slot];
      bool flag = r.w[6] >> slot & 1;
      bool clamped = want[k].value == kFeatMax || want[k].value == kFeatMin;
      // A value within 2^-12 LSB of a rounding tie may be 1 LSB off.
      double frac = want[k].exact - std::floor(want[k].exact);
      bool near_tie = !clamped && std::fabs(frac - 0.5) < std::ldexp(1.0, -12);
      bool ok = flag == want[k].flag && (got == want[k].value || (near_tie && std::abs(got - want[k].value) == 1));
      check(ok, "frame %d tile %d %s: %d (flag %d), expected %d (flag %d) for flux %llu", j, t,
            k ? "DLOGMIN" : "DLOGFLUX", got, flag, want[k].value, want[k].flag, (unsigned long long)n);
      if (clamped && !want[k].flag && want[k].exact != (double)want[k].value) seen->saturated++;
    }
  });

  for (size_t j = 0; j < flux.size(); j++) {
    seen->index = (int)j;
    seen->records = 0;
    int tag = send_frame(flux_frame(flux[j]), back_to_back(400));
    wait_started(tag);
    seen->frame = frame_number(tag);
    settle();
    drain(200000);
    check(seen->records == 16, "frame %zu: %d tile records", j, seen->records);
  }
  info("DLOGFLUX and DLOGMIN: %d results saturated by the clamp", seen->saturated);
  check(seen->saturated == 30, "%d saturated results, the stimulus gives 30", seen->saturated);
  closing_checks();
}

// SCORING UNDER THE RESET SET
// No shadowed register is written and no apply is made. A model is loaded
// and swapped in, and frames of the reset geometry are scored under it:
// 256 x 256 with 4 x 4 tiles of 64, pedestal 0, no saturation or bright
// level reached, every class threshold at 2^31 - 1 and record mode 1. Each
// frame record is compared with the model, and its winner, scores and
// features with the frame helper and ensemble scored here from the reset
// values.
void test_rules_reset_set() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  check(c.width == kSide && c.height == kSide, "case %s is %d x %d, not the reset geometry", c.name.c_str(),
        c.width, c.height);
  bring_up();
  const uint32_t reset_set[] = {
      HBD_RST_FRAME_W,   HBD_RST_FRAME_H,    HBD_RST_TILE_LOG2, HBD_RST_GRID_X0,   HBD_RST_GRID_Y0,
      HBD_RST_TILES_X,   HBD_RST_TILES_Y,    HBD_RST_PEDESTAL,  HBD_RST_SAT_LEVEL, HBD_RST_BRIGHT_THR,
      HBD_RST_CLASS_THR, HBD_RST_CLASS_THR,  HBD_RST_CLASS_THR, HBD_RST_CLASS_THR, HBD_RST_PERSIST,
      HBD_RST_RECORD_MODE, HBD_RST_TRIG_WIDTH};
  for (uint32_t i = 0; i < 17; i++) {
    uint32_t a = HBD_REG_FRAME_W + 4u * i;
    check(rd(HBD_LIVE(a)) == reset_set[i] && rd(a) == reset_set[i], "register 0x%03x not at its reset value", a);
  }
  mem_put(kImageA, e.image);
  wr(HBD_REG_MODEL_ADDR, kImageA);
  wr(HBD_REG_MODEL_LEN, (uint32_t)e.image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
  ctrl(HBD_CTRL_SWAP);

  // expected frame records, from the reset values
  struct Expect {
    uint32_t frame = 0;
    int tile = 0, cls = 0;
    int64_t score[4] = {0, 0, 0, 0};
    int32_t feat[32];
    uint32_t flags = 0;
    int seen = 0;
    int others = 0;
  };
  const int frames = 4;
  auto expect = std::make_shared<std::vector<Expect>>(frames);
  on_record([expect](const Record &r) {
    if (!r.okay) return;
    for (auto &x : *expect) {
      if (r.w[1] != x.frame) continue;
      if (rec_type(r) != 2) {
        x.others++;
        return;
      }
      x.seen++;
      bool same = rec_tile(r) == x.tile && rec_class(r) == x.cls && (r.w[5] & 0x7F) == 16 && r.w[6] == x.flags;
      for (int k = 0; k < 4; k++) same = same && (int32_t)r.w[8 + k] == (int32_t)x.score[k];
      for (int i = 0; i < 32; i++) same = same && (int32_t)r.w[16 + i] == x.feat[i];
      check(same, "frame %u record: tile %d class %d tiles %u flags 0x%08x, expected tile %d class %d flags 0x%08x",
            r.w[1], rec_tile(r), rec_class(r), r.w[5] & 0x7F, r.w[6], x.tile, x.cls, x.flags);
      check(rec_flags(r) == 0, "frame %u record flags 0x%02x, none expected", r.w[1], rec_flags(r));
    }
  });

  hbd_ref_fe_t *fe = hbd_ref_fe_new();
  const int32_t thr[4] = {(int32_t)HBD_RST_CLASS_THR, (int32_t)HBD_RST_CLASS_THR, (int32_t)HBD_RST_CLASS_THR,
                          (int32_t)HBD_RST_CLASS_THR};
  for (int j = 0; j < frames; j++) {
    const Frame &f = *c.frames[(size_t)j];
    std::vector<int32_t> feat(16 * 32);
    std::vector<uint32_t> flags(16);
    std::vector<double> dbl(16 * 32);
    hbd_ref_fe_frame(fe, f.pix.data(), f.w, build.pixel_w, 6, 0, 0, 4, 4, 0, 0xFFFF, 0xFFFF, 0, feat.data(),
                     flags.data(), dbl.data());
    Expect &x = (*expect)[(size_t)j];
    int64_t best = 0;
    for (int t = 0; t < 16; t++) {
      int64_t score[4], margin = 0;
      hbd_ref_ens_score(&e.ens, &feat[(size_t)t * 32], score);
      int cls = hbd_ref_tile_winner(score, thr, e.classes, &margin);
      if (t == 0 || margin > best) {
        best = margin;
        x.tile = t;
        x.cls = cls;
        std::memcpy(x.score, score, sizeof(score));
        std::memcpy(x.feat, &feat[(size_t)t * 32], sizeof(x.feat));
        x.flags = flags[(size_t)t];
      }
    }
    int tag = send_frame(c.frames[(size_t)j], traffic());
    wait_started(tag);
    x.frame = frame_number(tag);
  }
  hbd_ref_fe_free(fe);
  closing_checks();
  for (const auto &x : *expect)
    check(x.seen == 1 && x.others == 0, "frame %u: %d frame records and %d others, one frame record expected",
          x.frame, x.seen, x.others);
  check(triggers_seen() == 0 && rd(HBD_REG_CNT_APPLY_REF) == 0, "a trigger or an apply refusal under the reset set");
  check(rd(HBD_REG_CNT_ACCEPTED) == (uint32_t)frames && rd(HBD_REG_CNT_DECIDED) == (uint32_t)frames, "not every frame accepted and decided");
  rd(HBD_REG_STATUS);
}

// RING_RD WRITE AND A RECORD BEING MADE
// A ring of two slots holds one unread record, so the next frame record
// finds no free slot unless a RING_RD write frees one first. The record's
// edge is not seen at the ports, so it is measured from CNT_REC_MADE on
// repeated one-band frames under a steady bus, twice with reads one edge
// apart. A record is made one edge before its count edge, and the write
// lands from three edges before that making edge to three after it. A write
// at or after the making edge must leave the record dropped as overflow, and
// an earlier one must let it be written to slot 1. The model is given the
// making edge, and the measurement is repeated at the end.
void test_rules_ring_rd() {
  const Case &c = load_case(case_name("main256"));
  bus(steady_bus(4));
  bring_up(0);
  ring_setup(kRing, 64);
  load(kImageA, c.ens[0].image);
  small_set(1);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  const FramePtr first = crop(c.frames[0], kSmallW, kSmallH);
  const FramePtr next = crop(c.frames[1], kSmallW, kSmallH);
  send_frame(first, back_to_back(300));
  settle();
  drain(100000);
  const int lag = read_lag();

  // edges from the last beat to the frame record's count edge
  auto made_after = [&next, lag](int phase) -> int64_t {
    uint32_t before = rd_raw(HBD_REG_CNT_REC_MADE);
    uint64_t base = beats_transferred();
    send_frame(next, back_to_back(300));
    uint64_t e0 = wait_beats(base, kSmallW / 4 * kSmallH);
    uint64_t at = poll_until(HBD_REG_CNT_REC_MADE, [before](uint32_t v) { return v != before; }, phase, 4000);
    settle();
    drain(100000);
    return (int64_t)at - (int64_t)e0 - 1 - lag;
  };
  int64_t even = made_after(0), odd = made_after(1);
  int64_t delay = even < odd ? even : odd;
  check(std::abs(even - odd) <= 1, "frame record edge moved between repeats: %lld and %lld edges after the last beat",
        (long long)even, (long long)odd);
  const int64_t made = delay - 1;
  info("frame record counted %lld edges after the last beat (reads %lld and %lld), made at %lld", (long long)delay,
       (long long)even, (long long)odd, (long long)made);
  hbd_ref_rec_frame_delay(model(), (uint32_t)made);

  // a record dropped for a full ring is counted as overflow at the same edge
  ring_setup(kRing, 2);
  send_frame(first, back_to_back(300));
  settle();
  drain(100000);
  for (int phase = 0; phase < 2; phase++) {
    uint32_t before = rd_raw(HBD_REG_CNT_REC_OVERFLOW);
    uint64_t base = beats_transferred();
    send_frame(next, back_to_back(300));
    uint64_t e0 = wait_beats(base, kSmallW / 4 * kSmallH);
    uint64_t at = poll_until(HBD_REG_CNT_REC_OVERFLOW, [before](uint32_t v) { return v != before; }, phase, 4000);
    int64_t edge = (int64_t)at - (int64_t)e0 - 1 - lag;
    int64_t due = delay + ((delay + 1 + lag - phase) & 1);  // first read of this phase after it
    check(edge == due,
          "overflow of a frame record read %lld edges after the last beat, the record is made at %lld",
          (long long)edge, (long long)delay);
    settle();
    drain(100000);
  }

  // The offset at the making edge goes last, so that a record the model
  // waits for in vain there cannot disturb the others.
  for (int j : {-3, -2, -1, 1, 2, 3, 0}) {
    ring_setup(kRing, 2);
    send_frame(first, back_to_back(300));
    settle();
    drain(100000);
    check(rd(HBD_REG_RING_WR) == 1, "offset %d: the ring's one slot not filled", j);
    uint32_t dropped = rd(HBD_REG_CNT_REC_OVERFLOW);
    uint32_t written = rd(HBD_REG_CNT_REC_WRITTEN);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_REC_OVF));
    int tag = send_frame(next, back_to_back(300));
    wr_at(HBD_REG_RING_RD, 1, tag, kSmallH - 1, kSmallW / 4 - 1, (int)made + j);
    settle();
    drain(100000);
    bool lost = rd(HBD_REG_CNT_REC_OVERFLOW) == dropped + 1;
    bool kept = rd(HBD_REG_CNT_REC_WRITTEN) == written + 1;
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t wrp = rd(HBD_REG_RING_WR);
    if (j >= 0)
      check(lost && !kept && (irq & HBD_BIT(HBD_IRQ_REC_OVF)) && wrp == 1,
            "RING_RD written %d edges after the record's making edge: record %s, RING_WR %u", j,
            kept ? "written" : lost ? "dropped" : "lost without a count", wrp);
    else
      check(kept && !lost && !(irq & HBD_BIT(HBD_IRQ_REC_OVF)) && wrp == 0,
            "RING_RD written %d edges before the record's making edge: record %s, RING_WR %u", -j,
            kept ? "written" : lost ? "dropped" : "lost without a count", wrp);
    rd(HBD_REG_RING_RD);
  }

  hbd_ref_rec_frame_delay(model(), 0);
  ring_setup(kRing, 64);
  int64_t again = made_after(0);
  check(again == even, "frame record edge %lld after the sweep, %lld before", (long long)again, (long long)even);
  closing_checks();
}

// END OF INJECTION AND A TUSER BEAT
// One injected frame of two vectors under a steady bus. The edge at which
// STATUS.INJ_ACTIVE clears is measured from the request's edge over two
// repeats with reads one edge apart. Pixel frames then start with their
// tuser beat from three edges before that edge to three after it, and each
// repeat checks the edge again by reads on both sides. A frame that starts
// at or after the edge must be processed and an earlier one dropped whole.
void test_rules_inject_edge() {
  const Case &c = load_case(case_name("main256"));
  bus(steady_bus(4));
  bring_up(0);
  ring_setup(kRing, kRingSlots);
  load(kImageA, c.ens[0].image);
  small_set(2);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  const FramePtr pixel = crop(c.frames[0], kSmallW, kSmallH);
  send_frame(pixel, back_to_back(300));
  settle();
  std::vector<uint8_t> vectors(c.inject.begin(), c.inject.begin() + 2 * 128);
  mem_put(kInject, vectors);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 2);
  const int lag = read_lag();
  const uint32_t active = HBD_BIT(HBD_STAT_INJ_ACTIVE);

  // edges from the request to the clearing of INJ_ACTIVE
  auto clear_after = [lag](int phase) -> int64_t {
    ctrl(HBD_CTRL_INJECT);
    uint64_t w = last_access_edge();
    uint64_t at = wait_injection(phase);
    settle();
    rd(HBD_REG_INJ_STATUS);
    return (int64_t)at - (int64_t)w - 1 - lag;
  };
  int64_t even = clear_after(0), odd = clear_after(1);
  int64_t delay = even < odd ? even : odd;
  check(std::abs(even - odd) <= 1, "INJ_ACTIVE cleared %lld and %lld edges after the request in two repeats",
        (long long)even, (long long)odd);
  info("INJ_ACTIVE clears %lld edges after the request", (long long)delay);

  const int beats = kSmallW / 4 * kSmallH;
  for (int j = -3; j <= 3; j++) {
    uint32_t drops = rd(HBD_REG_CNT_INJ_DROP);
    uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
    ctrl(HBD_CTRL_INJECT);
    const uint64_t clear = last_access_edge() + (uint64_t)delay;
    const uint64_t start = clear + (uint64_t)(int64_t)j;
    auto tag = std::make_shared<int>(0);

    // the tuser beat is transferred at the edge after an idle item ends
    check(start > now() + 12, "tuser edge %llu planned too early", (unsigned long long)start);
    spawn("frame start", [tag, start, &pixel] {
      wait_until(start - 11);
      send_idle(10);
      *tag = send_frame(pixel, back_to_back(300));
    });
    // the model hears of the end before a beat at or after it
    spawn("injection end", [clear, start] {
      wait_until(start >= clear ? clear - 1 : clear);
      hbd_ref_inject_done(model(), clear);
    });

    // INJ_ACTIVE still set at the last read before the clear shows, and clear at the next
    uint64_t seen_set = clear + (uint64_t)lag - (uint64_t)(j & 1);
    wait_until(seen_set - 2);
    uint32_t before = rd_raw(HBD_REG_STATUS);
    uint64_t at_before = last_access_edge();
    uint32_t after = rd_raw(HBD_REG_STATUS);
    uint64_t at_after = last_access_edge();
    check(at_before == seen_set && (before & active) && !(after & active),
          "tuser %d edges from the end of injection: STATUS 0x%08x at edge %llu and 0x%08x at edge %llu", j, before,
          (unsigned long long)at_before, after, (unsigned long long)at_after);

    wait_for([tag] { return *tag != 0; }, 1000, "the frame to be queued");
    wait_stream();
    uint64_t first = last_beat_edge(*tag) - (uint64_t)(beats - 1);
    check(first == start, "tuser beat at edge %llu, %llu planned", (unsigned long long)first,
          (unsigned long long)start);
    settle();
    drain(100000);
    uint32_t now_drops = rd(HBD_REG_CNT_INJ_DROP);
    uint32_t now_accepted = rd(HBD_REG_CNT_ACCEPTED);
    if (j >= 0)
      check(now_drops == drops && now_accepted == accepted + 1,
            "tuser %d edges after INJ_ACTIVE cleared: %u dropped, %u accepted, the frame must be processed", j,
            now_drops - drops, now_accepted - accepted);
    else
      check(now_drops == drops + 1 && now_accepted == accepted,
            "tuser %d edges before INJ_ACTIVE cleared: %u dropped, %u accepted, the frame must be dropped", -j,
            now_drops - drops, now_accepted - accepted);
    rd(HBD_REG_INJ_STATUS);
  }
  closing_checks();
}

// FIRST INJECTION READ AND THE HAND-OVER POINT
// The block's memory holds decoy vectors at INJ_ADDR until the hand-over
// point, and the vectors the model scores from that edge on, so a read
// issued earlier scores the decoys and fails the record compare. Reads are
// served with no latency. First a request on line 3 of a frame that a short
// line on line 5 discards before its only band, whose hand-over point is
// the discarding beat. Then a request on line 10 of an accepted frame, whose
// frame end leaves the ensemble only after its records are made. The edge of
// its frame record is measured on an identical frame beforehand.
void test_rules_inject_handover() {
  const Case &c = load_case(case_name("main256"));
  bus(steady_bus(0));
  bring_up(0);
  ring_setup(kRing, kRingSlots);
  load(kImageA, c.ens[0].image);
  small_set(2);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  const FramePtr pixel = crop(c.frames[0], kSmallW, kSmallH);
  send_frame(pixel, back_to_back(300));
  settle();
  drain(100000);
  const int lag = read_lag();
  const int tiles = 2;
  const std::vector<uint8_t> vectors(c.inject.begin(), c.inject.begin() + tiles * 128);
  std::vector<uint8_t> decoy = vectors;
  for (size_t i = 0; i < decoy.size(); i += 4) decoy[i] ^= 0x5A;
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, (uint32_t)tiles);

  // injected tile records carry the vectors served after the hand-over
  auto tiles_seen = std::make_shared<int>(0);
  on_record([tiles_seen, &vectors](const Record &r) {
    if (!r.okay || rec_type(r) != 1 || !(rec_flags(r) & 1)) return;
    int t = rec_tile(r);
    bool same = t < 2;
    for (int i = 0; i < 32 && same; i++) {
      uint32_t w = word_at(vectors, (size_t)t * 128 + 4 * (size_t)i) & 0xFFFFFFu;
      same = r.w[16 + i] == (uint32_t)(((int32_t)(w ^ 0x800000u)) - 0x800000);
    }
    check(same, "injected tile %d scored on vectors read before the hand-over point", t);
    (*tiles_seen)++;
  });
  auto plant = [&vectors, &decoy] {
    mem_put(kInject, decoy);
    hbd_ref_mem_write(model(), kInject, vectors.data(), (uint32_t)vectors.size());
  };
  auto injection_done = [] {
    wait_injection(0);
    settle();
    drain(100000);
    rd(HBD_REG_INJ_STATUS);
  };

  // discard before the first band
  plant();
  StreamOpts cut = back_to_back(300);
  cut.short_line = 5;
  cut.short_beat = 7;
  cut.lines = 6;
  uint64_t base = beats_transferred();
  int tag = send_frame(pixel, cut);
  auto swapped = std::make_shared<uint64_t>(0);
  spawn("hand-over at the discard", [base, swapped, &vectors] {
    wait_beats(base, kSmallW / 4 * 5 + 8);
    mem_put(kInject, vectors);
    *swapped = now();
  });
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), tag, 3, 0, 0);
  injection_done();
  check(*swapped == last_beat_edge(tag), "vectors served from edge %llu, the discarding beat was at %llu",
        (unsigned long long)*swapped, (unsigned long long)last_beat_edge(tag));
  check(*tiles_seen == tiles, "%d injected tile records after the discarded frame, %d expected", *tiles_seen, tiles);

  // accepted frame: its frame record's edge, measured on an identical frame
  uint32_t before = rd_raw(HBD_REG_CNT_REC_MADE);
  int64_t made[2];
  for (int phase = 0; phase < 2; phase++) {
    uint32_t target = before + (uint32_t)(tiles + 1);
    uint64_t at_start = beats_transferred();
    send_frame(pixel, back_to_back(300));
    uint64_t e0 = wait_beats(at_start, kSmallW / 4 * kSmallH);
    uint64_t at = poll_until(HBD_REG_CNT_REC_MADE, [target](uint32_t v) { return v == target; }, phase, 4000);
    made[phase] = (int64_t)at - (int64_t)e0 - 1 - lag;
    settle();
    drain(100000);
    before = rd_raw(HBD_REG_CNT_REC_MADE);
  }
  int64_t delay = made[0] < made[1] ? made[0] : made[1];
  check(std::abs(made[0] - made[1]) <= 1, "frame record edge moved between repeats: %lld and %lld",
        (long long)made[0], (long long)made[1]);
  info("last record of a pixel frame made %lld edges after its last beat", (long long)delay);

  *tiles_seen = 0;
  plant();
  base = beats_transferred();
  tag = send_frame(pixel, back_to_back(300));
  spawn("hand-over after the records", [base, swapped, delay, &vectors] {
    wait_until(wait_beats(base, kSmallW / 4 * kSmallH) + (uint64_t)delay);
    mem_put(kInject, vectors);
    *swapped = now();
  });
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), tag, 10, 0, 0);
  injection_done();
  check(*swapped == last_beat_edge(tag) + (uint64_t)delay, "vectors served from edge %llu", (unsigned long long)*swapped);
  check(*tiles_seen == tiles, "%d injected tile records after the accepted frame, %d expected", *tiles_seen, tiles);
  closing_checks();
}

// UNCORRECTABLE WORD IN A READY BANK MEETING A SWAP OR A LOAD
// From reset, bank 0 is LIVE and bank 1 READY with a double-bit fault
// armed in its first tree word, and SCRUB_INT 1 is written with no traffic.
// The walk then reads every word of bank 0 before the fault, so the find's
// count edge (CNT_ECC_UNCORR) follows that write by a fixed count. It is
// measured on two repeats with reads one edge apart, checked against the
// edge at which STATUS shows bank 1 EMPTY, and given to the model in each
// later repeat. The find is made one edge before its count edge. A frame start with a swap pending then meets the find from two
// edges before its making edge to two after. At or after it, it must find bank 1
// EMPTY, leave the swap pending and score under bank 0. Earlier it takes
// the swap, and the find then marks the LIVE bank 1 corrupt. A CTRL.LOAD
// write meets the find from three edges before its making edge to two
// after. A load starts at the edge after its command, and a find made in
// the cycle the load starts is not reported, so a command at the making edge
// or later must count the find, and an earlier one must leave it unreported.
void test_rules_ready_find() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &live = c.ens[0];
  const Ensemble &ready = c.ens[1];
  const FramePtr pixel = crop(c.frames[0], kSmallW, kSmallH);
  bus(steady_bus(4));
  int lag = -1;

  auto bank_state = [](uint32_t status, int bank) { return (int)(status >> (HBD_STAT_BANK0_LSB + 4 * bank) & 7); };
  auto setup = [&]() -> uint64_t {
    reset(8);
    bring_up(0);
    ring_setup(kRing, kRingSlots);
    load(kImageA, live.image);
    small_set(1);
    wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
    Beat pulse;
    pulse.user = true;
    pulse.last = true;
    send_beats({pulse}, back_to_back(8));
    wait_stream();
    wait(16);
    wr(HBD_REG_ECC_INJ_WORD, 0);
    wr(HBD_REG_ECC_INJ, 3u << HBD_ECC_INJ_A_LSB | 20u << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_ARM) |
                            HBD_BIT(HBD_ECC_INJ_DOUBLE));
    load(kImageB, ready.image);
    uint32_t status = rd(HBD_REG_STATUS);
    check(bank_state(status, 0) == 3 && bank_state(status, 1) == 2, "STATUS 0x%08x, bank 0 LIVE and 1 READY expected",
          status);
    if (lag < 0) lag = read_lag();
    wr(HBD_REG_IRQ_STATUS, 0xFFFFu);
    wr(HBD_REG_SCRUB_INT, 1);
    return last_access_edge();
  };
  auto lost = [bank_state](uint32_t status) { return bank_state(status, 1) != 2; };

  // The find's count edge is taken from CNT_ECC_UNCORR, and the edge at
  // which STATUS shows bank 1 EMPTY is measured as well.
  auto measure = [&](uint32_t addr, const std::function<bool(uint32_t)> &done, const char *what) -> int64_t {
    int64_t found[2];
    for (int phase = 0; phase < 2; phase++) {
      uint64_t on = setup();
      uint64_t at = poll_until(addr, done, phase, 400000);
      found[phase] = (int64_t)at - (int64_t)on - 1 - lag;
      wait_scrub_settled();
      wr(HBD_REG_SCRUB_INT, 0);
    }
    check(std::abs(found[0] - found[1]) <= 1, "%s %lld and %lld edges after SCRUB_INT in two repeats", what,
          (long long)found[0], (long long)found[1]);
    return found[0] < found[1] ? found[0] : found[1];
  };
  const int64_t delay = measure(HBD_REG_CNT_ECC_UNCORR, [](uint32_t v) { return v != 0; }, "find counted");
  const int64_t emptied = measure(HBD_REG_STATUS, lost, "READY bank emptied");
  info("scrubber's find counted %lld edges after SCRUB_INT is written, bank 1 shown EMPTY from %lld", (long long)delay,
       (long long)emptied);
  check(emptied == delay, "STATUS shows the lost bank EMPTY %lld edges after the find's count edge",
        (long long)(emptied - delay));

  // Frame record of the frame that meets the find
  struct Seen {
    uint32_t frame = 0;
    uint32_t model_id = 0;
    uint32_t flags = 0;
    int records = 0;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen](const Record &r) {
    if (!r.okay || rec_type(r) != 2 || r.w[1] != seen->frame) return;
    seen->records++;
    seen->model_id = r.w[4];
    seen->flags = rec_flags(r);
  });

  for (int j = -2; j <= 2; j++) {
    const uint64_t counted_at = setup() + (uint64_t)delay;
    const uint64_t find = counted_at - 1;
    check(hbd_ref_scrub_found(model(), 1, counted_at) == 0, "find counted at edge %llu outside the model's window",
          (unsigned long long)counted_at);
    info("frame start %d edges from the find's making edge", j);
    ctrl(HBD_CTRL_SWAP);
    const uint64_t start = find + (uint64_t)(int64_t)j;
    auto tag = std::make_shared<int>(0);
    check(start > now() + 12, "tuser edge %llu planned too early", (unsigned long long)start);
    spawn("frame start", [tag, start, &pixel] {
      wait_until(start - 11);
      send_idle(10);
      *tag = send_frame(pixel, back_to_back(300));
    });
    // the find not yet counted at the last read before its count edge shows, and counted at the next
    uint64_t seen_before = counted_at + (uint64_t)lag - (uint64_t)(j & 1);
    wait_until(seen_before - 2);
    uint32_t count_before = rd_raw(HBD_REG_CNT_ECC_UNCORR);
    uint64_t at_before = last_access_edge();
    uint32_t count_after = rd_raw(HBD_REG_CNT_ECC_UNCORR);
    check(at_before == seen_before && count_before == 0 && count_after == 1,
          "frame start %d edges from the find: CNT_ECC_UNCORR %u at edge %llu and %u two edges later", j, count_before,
          (unsigned long long)at_before, count_after);

    // stop the scrubber before its next pass can find the word again
    wait_until(find + 200);
    wr(HBD_REG_SCRUB_INT, 0);
    wait_for([tag] { return *tag != 0; }, 1000, "the frame to be queued");
    wait_started(*tag);
    seen->frame = frame_number(*tag);
    seen->records = 0;
    settle();
    drain(100000);
    uint64_t first = last_beat_edge(*tag) - (uint64_t)(kSmallW / 4 * kSmallH - 1);
    check(first == start, "tuser beat at edge %llu, %llu planned", (unsigned long long)first,
          (unsigned long long)start);

    uint32_t status = rd(HBD_REG_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    rd(HBD_REG_CNT_ECC_UNCORR);
    rd(HBD_REG_MODEL_ID0);
    rd(HBD_REG_MODEL_ID1);
    bool pending = status >> HBD_STAT_SWAP_PEND & 1;
    bool corrupt = status >> HBD_STAT_CORRUPT1 & 1;
    if (j >= 0) {
      check(bank_state(status, 1) == 0 && bank_state(status, 0) == 3 && pending && corrupt,
            "frame start %d edges after the find: STATUS 0x%08x, bank 1 EMPTY and corrupt with the swap pending expected",
            j, status);
      check((irq & HBD_BIT(HBD_IRQ_BANK_LOST)) && !(irq & HBD_BIT(HBD_IRQ_SWAP)),
            "frame start %d edges after the find: IRQ_STATUS 0x%04x", j, irq);
      check(seen->records == 1 && seen->model_id == live.model_id && !(seen->flags & 2),
            "frame start %d edges after the find: scored under model %u, flags 0x%02x, valid under %u expected", j,
            seen->model_id, seen->flags, live.model_id);
    } else {
      check(bank_state(status, 1) == 3 && !pending && corrupt,
            "frame start %d edges before the find: STATUS 0x%08x, bank 1 LIVE and corrupt expected", -j, status);
      check(!(irq & HBD_BIT(HBD_IRQ_BANK_LOST)) && (irq & HBD_BIT(HBD_IRQ_SWAP)),
            "frame start %d edges before the find: IRQ_STATUS 0x%04x", -j, irq);
      check(seen->records == 1 && seen->model_id == ready.model_id && (seen->flags & 2),
            "frame start %d edges before the find: scored under model %u, flags 0x%02x, invalid under %u expected", -j,
            seen->model_id, seen->flags, ready.model_id);
    }
  }

  for (int j = -3; j <= 2; j++) {
    const uint64_t counted_at = setup() + (uint64_t)delay;
    const uint64_t find = counted_at - 1;
    check(hbd_ref_scrub_found(model(), 1, counted_at) == 0, "find counted at edge %llu outside the model's window",
          (unsigned long long)counted_at);
    mem_put(kImageB, ready.image);
    wr(HBD_REG_MODEL_ADDR, kImageB);
    wr(HBD_REG_MODEL_LEN, (uint32_t)ready.image.size());
    info("CTRL.LOAD %d edges from the find's making edge", j);
    const uint64_t command = find + (uint64_t)(int64_t)j;
    check(command > now() + 2, "load command at edge %llu planned too early", (unsigned long long)command);
    wait_until(command - 2);
    ctrl(HBD_CTRL_LOAD);
    check(last_access_edge() == command, "CTRL.LOAD written at edge %llu, %llu planned",
          (unsigned long long)last_access_edge(), (unsigned long long)command);
    wait_load();
    wr(HBD_REG_SCRUB_INT, 0);
    uint32_t status = rd(HBD_REG_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t uncorrectable = rd(HBD_REG_CNT_ECC_UNCORR);
    rd(HBD_REG_LOAD_STATUS);
    bool counted = j >= 0;
    check(bank_state(status, 1) == 2 && !(status >> HBD_STAT_CORRUPT1 & 1),
          "load %d edges from the find: STATUS 0x%08x, bank 1 READY and clean expected", j, status);
    check(uncorrectable == (counted ? 1u : 0u) && ((irq >> HBD_IRQ_BANK_LOST & 1) != 0) == counted,
          "load %d edges from the find: CNT_ECC_UNCORR %u, IRQ_STATUS 0x%04x, the find %s expected", j, uncorrectable,
          irq, counted ? "counted" : "dropped");
  }
  closing_checks();
}

}  // namespace tb_rules
