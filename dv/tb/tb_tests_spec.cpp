#include <cstdint>
#include <iterator>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace tb_records {
void hold_write(int channels);
}

namespace tb {

namespace {

// MEMORY MAP
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingOther = 0x00900000u;
const uint32_t kRingSlots = 1024;
const uint32_t kNeverHit = 0x7FFFFFFFu;
const uint32_t kAlwaysHit = 0x80000000u;
const int kHoldB = 4;

// SOFTWARE STEPS
void bring_up(uint32_t ring_slots = kRingSlots) {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00010000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000001u);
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

void load(uint32_t addr, const std::vector<uint8_t> &image) {
  mem_put(addr, image);
  wr(HBD_REG_MODEL_ADDR, addr);
  wr(HBD_REG_MODEL_LEN, (uint32_t)image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
}

bool wait_inject(uint64_t timeout) {
  uint64_t start = now();
  wait(16);
  while (rd_raw(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_INJ_ACTIVE)) {
    if (now() - start > timeout) {
      check(false, "injection still active after %llu cycles", (unsigned long long)timeout);
      return false;
    }
    wait(64);
  }
  hbd_ref_inject_done(model(), last_access_edge());
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);
  rd(HBD_REG_INJ_STATUS);
  return true;
}

// SHADOWED SET
// The case's set, as register offset and value, in offset order.
using Set = std::vector<std::pair<uint32_t, uint32_t>>;

Set case_set(const Case &c, const Ensemble *e) {
  auto v = [&c](const char *k) {
    auto p = c.set.find(k);
    return p == c.set.end() ? 0u : (uint32_t)p->second;
  };
  Set s = {{HBD_REG_FRAME_W, (uint32_t)c.width},   {HBD_REG_FRAME_H, (uint32_t)c.height},
           {HBD_REG_TILE_LOG2, v("tile_log2")},    {HBD_REG_GRID_X0, v("grid_x0")},
           {HBD_REG_GRID_Y0, v("grid_y0")},        {HBD_REG_TILES_X, v("tiles_x")},
           {HBD_REG_TILES_Y, v("tiles_y")},        {HBD_REG_PEDESTAL, v("pedestal")},
           {HBD_REG_SAT_LEVEL, v("sat_level")},    {HBD_REG_BRIGHT_THR, v("bright_thr")}};
  for (uint32_t i = 0; i < 4; i++)
    s.push_back({HBD_REG_CLASS_THR0 + 4u * i, e ? (uint32_t)e->thr[i] : HBD_RST_CLASS_THR});
  s.push_back({HBD_REG_PERSIST, 1u << HBD_PERSIST_K_LSB | 1u << HBD_PERSIST_N_LSB});
  s.push_back({HBD_REG_RECORD_MODE, 2});
  s.push_back({HBD_REG_TRIG_WIDTH, 4});
  return s;
}

Set with(Set s, const Set &changes) {
  for (const auto &ch : changes)
    for (auto &r : s)
      if (r.first == ch.first) r.second = ch.second;
  return s;
}

void write_set(const Set &s) {
  for (const auto &r : s) wr(r.first, r.second);
}

uint32_t persist(int k, int n) { return (uint32_t)k << HBD_PERSIST_K_LSB | (uint32_t)n << HBD_PERSIST_N_LSB; }

Set thresholds(uint32_t thr) {
  Set s;
  for (uint32_t i = 0; i < 4; i++) s.push_back({HBD_REG_CLASS_THR0 + 4u * i, thr});
  return s;
}

Set join(Set a, const Set &b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

// STIMULUS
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

int scene_frames(const Case &c) {
  int n = 0;
  for (const auto &k : c.frame_kind) n += k == "scene";
  return n;
}

int frame_index(const Case &c, const std::string &kind) {
  for (size_t i = 0; i < c.frame_kind.size(); i++)
    if (c.frame_kind[i] == kind) return (int)i;
  check(false, "case %s has no %s frame", c.name.c_str(), kind.c_str());
  return 0;
}

FramePtr crop(const FramePtr &f, int side) {
  auto out = std::make_shared<Frame>();
  out->w = side;
  out->h = side;
  out->pix.resize((size_t)side * (size_t)side);
  for (int y = 0; y < side; y++)
    for (int x = 0; x < side; x++)
      out->pix[(size_t)y * (size_t)side + (size_t)x] = f->pix[(size_t)y * (size_t)f->w + (size_t)x];
  return out;
}

// A tuser beat with tlast: a frame start that a short line discards at once.
void frame_pulse() {
  Beat b;
  b.user = true;
  b.last = true;
  send_beats({b}, back_to_back(8));
  wait_stream();
  wait(16);
}

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }

void closing_checks() {
  settle();
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  static const uint32_t regs[] = {HBD_REG_STATUS,     HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM,  HBD_REG_RING_WR,
                                  HBD_REG_RING_RD,    HBD_REG_REC_INFLIGHT};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
}

// Register offsets by access type
const uint32_t kReadWrite[] = {
    HBD_REG_IRQ_ENABLE, HBD_REG_MODEL_ADDR,   HBD_REG_MODEL_LEN, HBD_REG_SCRUB_INT,
    HBD_REG_ECC_INJ,    HBD_REG_ECC_INJ_WORD, HBD_REG_RING_BASE, HBD_REG_RING_SIZE,
    HBD_REG_RING_RD,    HBD_REG_INJ_ADDR,     HBD_REG_INJ_FRAMES, HBD_REG_INJ_TILES,
    HBD_REG_TS_LOAD_LO, HBD_REG_TS_LOAD_HI};
const uint32_t kReadOnly[] = {
    HBD_REG_ID,        HBD_REG_BUILD0,     HBD_REG_BUILD1,    HBD_REG_STATUS,
    HBD_REG_LOAD_STATUS, HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM, HBD_REG_MODEL_ID0,
    HBD_REG_MODEL_ID1, HBD_REG_RING_WR,    HBD_REG_TS_LO,     HBD_REG_TS_HI,
    HBD_REG_REC_INFLIGHT, HBD_REG_CNT_TRIG_LATE};
const uint32_t kUnlisted[] = {0x00C, 0x034, 0x038, 0x03C, 0x084, 0x088, 0x08C, 0x0A4,
                              0x0A8, 0x0AC, 0x0CC, 0x0E0, 0x0FC, 0x100, 0x13C, 0x184,
                              0x1FC, 0x250, 0x2FC, 0x400, 0x800, 0xFFC};

}  // namespace

// REGISTER MAP
// Reset values of every word offset, field masks and byte strobes on every
// read-write and shadowed register, PSLVERR with no effect on read-only and
// unlisted offsets, ignored address bits 1:0, byte strobes on CTRL, irq_o
// against IRQ_ENABLE, and the TS_HI latch across a carry out of TS_LO.
void test_spec_registers() {
  for (uint32_t a = 0; a < 0x1000; a += 4) rd(a);
  for (uint32_t low = 1; low < 4; low++) {
    rd(HBD_REG_ID | low);
    rd(HBD_REG_BUILD1 | low);
    rd(HBD_LIVE(HBD_REG_TILES_X) | low);
  }

  // read-write and shadowed registers
  const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5C3F00Fu, 0x5A3C0FF0u};
  std::vector<uint32_t> writable(std::begin(kReadWrite), std::end(kReadWrite));
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) writable.push_back(a);
  for (uint32_t a : writable) {
    for (uint32_t p : patterns) {
      check(wr(a, p), "write of 0x%08x to 0x%03x refused", p, a);
      rd(a);
    }
    wr(a, 0xFFFFFFFFu, 0x5);
    rd(a);
    wr(a, 0x00000000u, 0x2);
    rd(a);
    wr(a, 0x12345678u, 0x8);
    rd(a);
    wr(a | 2u, 0x0000C3C3u, 0x3);
    rd(a);
  }
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));
  wr(HBD_REG_IRQ_STATUS, 0xFFFFFFFFu);

  // read-only and unlisted offsets
  std::vector<uint32_t> refused(std::begin(kReadOnly), std::end(kReadOnly));
  for (uint32_t a = HBD_LIVE(HBD_REG_FRAME_W); a <= HBD_LIVE(HBD_REG_TRIG_WIDTH); a += 4) refused.push_back(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) refused.push_back(a);
  refused.insert(refused.end(), std::begin(kUnlisted), std::end(kUnlisted));
  for (uint32_t a : refused) {
    check(!wr(a, 0xFFFFFFFFu), "write to 0x%03x completed without PSLVERR", a);
    rd(a);
  }

  // back to the reset set, then the whole map again
  const uint32_t reset_set[] = {
      HBD_RST_FRAME_W,    HBD_RST_FRAME_H,   HBD_RST_TILE_LOG2,  HBD_RST_GRID_X0,
      HBD_RST_GRID_Y0,    HBD_RST_TILES_X,   HBD_RST_TILES_Y,    HBD_RST_PEDESTAL,
      HBD_RST_SAT_LEVEL,  HBD_RST_BRIGHT_THR, HBD_RST_CLASS_THR, HBD_RST_CLASS_THR,
      HBD_RST_CLASS_THR,  HBD_RST_CLASS_THR, HBD_RST_PERSIST,    HBD_RST_RECORD_MODE,
      HBD_RST_TRIG_WIDTH};
  for (uint32_t i = 0; i < 17; i++) wr(HBD_REG_FRAME_W + 4u * i, reset_set[i]);
  for (uint32_t a : kReadWrite) wr(a, 0);
  for (uint32_t a = 0; a < 0x300; a += 4) rd(a);

  // CTRL honours its strobes: CNT_CLR in byte 0 acts only with strobe 0
  std::vector<Beat> stray(3);
  send_beats(stray, back_to_back(4));
  wait_stream();
  wait(4);
  check(rd(HBD_REG_CNT_STRAY) == 3, "three stray beats after reset not counted");
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_CNT_CLR), 0xE);
  check(rd(HBD_REG_CNT_STRAY) == 3, "CTRL.CNT_CLR acted with its byte strobe off");
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_CNT_CLR), 0x1);
  check(rd(HBD_REG_CNT_STRAY) == 0, "CTRL.CNT_CLR did not clear CNT_STRAY");
  rd(HBD_REG_CTRL);

  // irq_o follows IRQ_STATUS & IRQ_ENABLE; a refused injection raises INJ_ERR
  wr(HBD_REG_IRQ_ENABLE, 0);
  wr(HBD_REG_IRQ_STATUS, 0xFFFFu);
  ctrl(HBD_CTRL_INJECT);
  wait(3);
  uint32_t status = rd(HBD_REG_IRQ_STATUS);
  check(status & HBD_BIT(HBD_IRQ_INJ_ERR), "IRQ_STATUS 0x%04x after a refused injection", status);
  check(!irq_level(), "irq_o high with IRQ_ENABLE 0");
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_INJ_ERR));
  wait(3);
  check(irq_level(), "irq_o low with INJ_ERR pending and enabled");
  wr(HBD_REG_IRQ_ENABLE, ~HBD_BIT(HBD_IRQ_INJ_ERR) & 0xFFFFu);
  wait(3);
  status = rd(HBD_REG_IRQ_STATUS);
  wait(2);
  check(irq_level() == ((status & ~HBD_BIT(HBD_IRQ_INJ_ERR) & 0xFFFFu) != 0),
        "irq_o %d with IRQ_STATUS 0x%04x and only other sources enabled", irq_level(), status);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_INJ_ERR));
  wr(HBD_REG_IRQ_STATUS, ~HBD_BIT(HBD_IRQ_INJ_ERR) & 0xFFFFu);
  wait(3);
  check(irq_level(), "a W1C write of other bits cleared INJ_ERR");
  wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_INJ_ERR));
  wait(3);
  check(!irq_level(), "irq_o high after INJ_ERR was cleared");
  rd(HBD_REG_IRQ_STATUS);

  // TS_HI keeps what the last TS_LO read latched, across a carry into bit 32
  const uint64_t ts0 = 0x00000007FFFFF000ull;
  wr(HBD_REG_TS_LOAD_LO, (uint32_t)ts0);
  wr(HBD_REG_TS_LOAD_HI, (uint32_t)(ts0 >> 32));
  ctrl(HBD_CTRL_TS_LOAD);
  uint64_t loaded = last_access_edge();
  auto near = [ts0, loaded](uint64_t value, uint64_t at) {
    uint64_t want = ts0 + (at - 1 - loaded);
    return value == want || value + 1 == want;
  };
  uint32_t lo = rd_raw(HBD_REG_TS_LO);
  uint64_t at = last_access_edge();
  check(near((uint64_t)7 << 32 | lo, at), "TS_LO 0x%08x at edge %llu, %llu edges after the load", lo,
        (unsigned long long)at, (unsigned long long)(at - loaded));
  wait(6000);
  uint32_t hi = rd_raw(HBD_REG_TS_HI);
  check(hi == 7, "TS_HI %u after the carry with no new TS_LO read, the latched 7 expected", hi);
  lo = rd_raw(HBD_REG_TS_LO);
  at = last_access_edge();
  hi = rd_raw(HBD_REG_TS_HI);
  check(near((uint64_t)hi << 32 | lo, at), "timestamp 0x%08x%08x at edge %llu after the carry", hi, lo,
        (unsigned long long)at);
  rd(HBD_REG_STATUS);
}

// SET VALIDITY
// Every rule of a valid set broken on its own where the other rules allow
// it, each apply taken by a frame start that a short line then discards,
// then sets on the limits of every rule, which must be taken. A scored frame
// under the case's set follows.
void test_spec_apply() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  int tmax = 0;
  while ((2 << tmax) <= build.tile_max) tmax++;
  bring_up();

  // with no LIVE bank both loads target bank 0, so the second overwrites a
  // READY bank and is the one swapped in
  load(kImageB, c.ens[1].image);
  rd(HBD_REG_MODEL_ID0);
  load(kImageA, e.image);
  check(rd(HBD_REG_MODEL_ID0) == e.model_id, "READY bank 0 not overwritten by the second load");
  rd(HBD_REG_MODEL_ID1);
  const Set good = case_set(c, &e);
  write_set(good);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], traffic());
  settle();

  struct Trial {
    const char *rule;
    Set changes;
  };
  std::vector<Trial> refused = {
      {"FRAME_W not a multiple of 4", {{HBD_REG_FRAME_W, 258}}},
      {"FRAME_W below 64", {{HBD_REG_FRAME_W, 60}}},
      {"FRAME_W above 4096", {{HBD_REG_FRAME_W, 4100}}},
      {"FRAME_H not a multiple of 4", {{HBD_REG_FRAME_H, 262}}},
      {"FRAME_H above 4096", {{HBD_REG_FRAME_H, 4100}}},
      {"FRAME_H zero", {{HBD_REG_FRAME_H, 0}}},
      {"TILE_LOG2 below 6", {{HBD_REG_TILE_LOG2, 5}}},
      {"TILE_LOG2 above log2 TILE_MAX",
       {{HBD_REG_TILE_LOG2, (uint32_t)tmax + 1}, {HBD_REG_FRAME_W, 4096}, {HBD_REG_FRAME_H, 4096},
        {HBD_REG_TILES_X, 1}, {HBD_REG_TILES_Y, 1}}},
      {"GRID_X0 not a multiple of 4", {{HBD_REG_GRID_X0, 2}, {HBD_REG_TILES_X, 3}}},
      {"TILES_X zero", {{HBD_REG_TILES_X, 0}}},
      {"TILES_X above 8", {{HBD_REG_TILES_X, 9}, {HBD_REG_TILES_Y, 1}, {HBD_REG_FRAME_W, 1024}}},
      {"TILES_Y zero", {{HBD_REG_TILES_Y, 0}}},
      {"TILES_Y above 64", {{HBD_REG_TILES_Y, 65}, {HBD_REG_TILES_X, 1}, {HBD_REG_FRAME_H, 4096}}},
      {"TILES_X * TILES_Y above 64", {{HBD_REG_TILES_X, 2}, {HBD_REG_TILES_Y, 33}, {HBD_REG_FRAME_H, 2112}}},
      {"grid beyond FRAME_W", {{HBD_REG_GRID_X0, 4}}},
      {"grid beyond FRAME_H", {{HBD_REG_GRID_Y0, 1}}},
      {"k zero", {{HBD_REG_PERSIST, persist(0, 1)}}},
      {"k above n", {{HBD_REG_PERSIST, persist(3, 2)}}},
      {"n above 16", {{HBD_REG_PERSIST, persist(1, 17)}}},
      {"RECORD_MODE 3", {{HBD_REG_RECORD_MODE, 3}}},
      {"TRIG_WIDTH zero", {{HBD_REG_TRIG_WIDTH, 0}}},
  };
  // W and H of at least 64 give at least 1,024 beats, so the frame length
  // rule can be broken only in a build with L of 1,024 or more.
  if (build.latency >= 1024)
    refused.push_back({"W * H / 4 not above L",
                       {{HBD_REG_FRAME_W, 64}, {HBD_REG_FRAME_H, 64}, {HBD_REG_TILES_X, 1}, {HBD_REG_TILES_Y, 1}}});
  else
    info("frame length rule W * H / 4 > L not broken: L = %u is below the 1,024 beats of the smallest frame",
         build.latency);

  uint32_t refusals = rd(HBD_REG_CNT_APPLY_REF);
  for (const auto &t : refused) {
    write_set(with(good, t.changes));
    ctrl(HBD_CTRL_APPLY);
    frame_pulse();
    refusals++;
    uint32_t count = rd(HBD_REG_CNT_APPLY_REF);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t status = rd(HBD_REG_STATUS);
    check(count == refusals && (irq & HBD_BIT(HBD_IRQ_APPLY_ERR)) && !(status & HBD_BIT(HBD_STAT_APPLY_PEND)),
          "%s: CNT_APPLY_REF %u (expected %u), IRQ_STATUS 0x%04x, STATUS 0x%08x", t.rule, count, refusals,
          irq, status);
    for (const auto &r : good) check(rd(HBD_LIVE(r.first)) == r.second, "%s: live copy of 0x%03x changed", t.rule, r.first);
    for (const auto &r : t.changes) rd(r.first);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_APPLY_ERR));
  }

  std::vector<Trial> taken = {
      {"64 tiles of 8 x 8", {{HBD_REG_FRAME_W, 512}, {HBD_REG_FRAME_H, 512}, {HBD_REG_TILES_X, 8}, {HBD_REG_TILES_Y, 8}}},
      {"FRAME_W 4096 and FRAME_H 64",
       {{HBD_REG_FRAME_W, 4096}, {HBD_REG_FRAME_H, 64}, {HBD_REG_TILES_X, 8}, {HBD_REG_TILES_Y, 1}}},
      {"TILES_Y 64", {{HBD_REG_FRAME_H, 4096}, {HBD_REG_TILES_X, 1}, {HBD_REG_TILES_Y, 64}}},
      {"TILE_LOG2 at log2 TILE_MAX",
       {{HBD_REG_TILE_LOG2, (uint32_t)tmax}, {HBD_REG_FRAME_W, 1u << tmax}, {HBD_REG_FRAME_H, 1u << tmax},
        {HBD_REG_TILES_X, 1}, {HBD_REG_TILES_Y, 1}}},
      {"grid at the bottom right", {{HBD_REG_GRID_X0, 192}, {HBD_REG_GRID_Y0, 191}, {HBD_REG_TILES_X, 1}, {HBD_REG_TILES_Y, 1}}},
      {"k = n = 16", {{HBD_REG_PERSIST, persist(16, 16)}}},
      {"RECORD_MODE 0 and TRIG_WIDTH 255", {{HBD_REG_RECORD_MODE, 0}, {HBD_REG_TRIG_WIDTH, 255}}},
  };
  for (const auto &t : taken) {
    Set s = with(good, t.changes);
    write_set(s);
    ctrl(HBD_CTRL_APPLY);
    frame_pulse();
    check(rd(HBD_REG_CNT_APPLY_REF) == refusals, "%s: apply refused", t.rule);
    for (const auto &r : s) check(rd(HBD_LIVE(r.first)) == r.second, "%s: live copy of 0x%03x not taken", t.rule, r.first);
    rd(HBD_REG_STATUS);
  }

  write_set(good);
  ctrl(HBD_CTRL_APPLY);
  send_frame(c.frames[1], traffic());
  send_frame(c.frames[2], traffic());
  closing_checks();
  uint32_t shorts = rd(HBD_REG_CNT_SHORT);
  check(shorts == refused.size() + taken.size(), "CNT_SHORT %u after %zu frame pulses", shorts,
        refused.size() + taken.size());
}

// PERSISTENCE
// k-of-n persistence on one-band frames whose hits are set by the class
// thresholds, applied frame by frame. Each step gives k, n, the trigger
// width, the record mode and a pattern of hits (H), misses (M) and frames
// discarded by a short line (D), which must leave persistence unchanged.
// The expected triggers are counted here from the rule, apart from the model.
void test_spec_persist() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int scenes = scene_frames(c);
  const int side = 128;
  std::vector<FramePtr> frames;
  for (int j = 0; j < scenes; j++) frames.push_back(crop(c.frames[(size_t)j], side));
  bring_up();
  onnx_register(e);
  load(kImageA, e.image);
  Set base = with(case_set(c, &e), {{HBD_REG_FRAME_W, side},
                                    {HBD_REG_FRAME_H, side},
                                    {HBD_REG_TILE_LOG2, 6},
                                    {HBD_REG_GRID_X0, 0},
                                    {HBD_REG_GRID_Y0, 0},
                                    {HBD_REG_TILES_X, 2},
                                    {HBD_REG_TILES_Y, 2},
                                    {HBD_REG_RECORD_MODE, 1}});
  base = with(base, thresholds(kNeverHit));
  write_set(base);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(frames[0], traffic());
  settle();

  struct Step {
    int k, n, width, mode;
    const char *pattern;
  };
  const Step steps[] = {
      {2, 3, 1, 0, "HMHHMMHMDHHHM"},
      {4, 16, 255, 1, "HHMHMMMMMMMMMMMMHHDMH"},
      {16, 16, 7, 0, "HHHHHHHHHHHHHHHHMH"},
      {1, 1, 4, 0, "MHD"},
  };
  std::vector<int> entries = {0};  // decided frames, 1 for a hit, oldest first
  uint64_t expected = 0;
  int frame = 1;
  for (const auto &s : steps) {
    for (const char *p = s.pattern; *p; p++, frame++) {
      bool hit = *p == 'H';
      write_set(join(thresholds(hit ? kAlwaysHit : kNeverHit),
                     {{HBD_REG_PERSIST, persist(s.k, s.n)},
                      {HBD_REG_TRIG_WIDTH, (uint32_t)s.width},
                      {HBD_REG_RECORD_MODE, (uint32_t)s.mode}}));
      ctrl(HBD_CTRL_APPLY);
      StreamOpts o = back_to_back(200);
      if (*p == 'D') {
        o.short_line = side / 2;
        o.short_beat = 3;
      }
      send_frame(frames[(size_t)(frame % scenes)], o);
      wait_stream();
      if (*p == 'D') continue;
      entries.push_back(hit ? 1 : 0);
      int window = 0;
      for (int i = 0; i < s.n && i < (int)entries.size(); i++) window += entries[entries.size() - 1 - (size_t)i];
      if (hit && window >= s.k) expected++;
    }
    settle();
  }
  write_set(base);
  ctrl(HBD_CTRL_APPLY);
  send_frame(frames[1], traffic());
  closing_checks();
  check(triggers_seen() == expected, "trigger_o rose %llu times, the persistence rule gives %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)expected);
  check(rd(HBD_REG_CNT_TRIGGERS) == expected, "CNT_TRIGGERS against the persistence rule");
  info("persistence: %llu triggers over %d pattern frames", (unsigned long long)expected, frame - 1);
}

// RING POINTERS
// RING_SIZE 0 and 1 take no record. A ring of 3 slots with software away
// takes exactly 2, and a reader then lets the write pointer wrap. A write to
// RING_BASE sets both pointers to 0. CTRL.CNT_CLR with records held in the
// buffer loads CNT_REC_MADE with REC_INFLIGHT, and a clear on the edge of a
// stray beat still counts that beat.
void test_spec_ring() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int scenes = scene_frames(c);
  const int side = 128;
  std::vector<FramePtr> frames;
  for (int j = 0; j < scenes; j++) frames.push_back(crop(c.frames[(size_t)j], side));
  auto frame = [&frames, scenes](int i) { return frames[(size_t)(i % scenes)]; };
  bring_up(0);
  onnx_register(e);
  load(kImageA, e.image);
  Set base = with(case_set(c, &e), {{HBD_REG_FRAME_W, side},
                                    {HBD_REG_FRAME_H, side},
                                    {HBD_REG_TILE_LOG2, 6},
                                    {HBD_REG_GRID_X0, 0},
                                    {HBD_REG_GRID_Y0, 0},
                                    {HBD_REG_TILES_X, 2},
                                    {HBD_REG_TILES_Y, 2},
                                    {HBD_REG_RECORD_MODE, 1}});
  write_set(base);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  int n = 0;

  // no slot, then one slot: every record dropped, nothing written
  for (uint32_t slots : {0u, 1u}) {
    if (slots) ring_setup(kRing, slots);
    uint32_t overflow = rd(HBD_REG_CNT_REC_OVERFLOW);
    uint64_t writes = writes_seen();
    send_frame(frame(n++), back_to_back(100));
    send_frame(frame(n++), back_to_back(100));
    settle();
    wait(400);
    check(rd(HBD_REG_CNT_REC_OVERFLOW) == overflow + 2, "RING_SIZE %u: two frame records not dropped", slots);
    check(writes_seen() == writes, "RING_SIZE %u: %llu write bursts issued", slots,
          (unsigned long long)(writes_seen() - writes));
    check(rd(HBD_REG_RING_WR) == 0, "RING_SIZE %u: RING_WR moved", slots);
  }

  // three slots and no reader: two records written, two dropped
  ring_setup(kRing, 3);
  uint32_t overflow = rd(HBD_REG_CNT_REC_OVERFLOW);
  for (int j = 0; j < 4; j++) send_frame(frame(n++), back_to_back(100));
  settle();
  drain(100000);
  check(rd(HBD_REG_CNT_REC_OVERFLOW) == overflow + 2, "ring of 3 slots: not exactly two records dropped");
  check(rd(HBD_REG_RING_WR) == 2, "ring of 3 slots: RING_WR not at slot 2");
  rd(HBD_REG_STATUS);

  // a reader frees the slots and the write pointer wraps twice, ending at
  // slot 2 so that the clear below is seen
  ring_reader(150);
  for (int j = 0; j < 6; j++) send_frame(frame(n++), back_to_back(400));
  settle();
  drain(100000);
  wait(1000);
  ring_reader_stop();
  wait(400);
  check(rd(HBD_REG_RING_WR) == 2 && rd(HBD_REG_RING_RD) == 2, "ring of 3 slots: pointers not at slot 2");
  check(ring_records_read() == 8, "ring of 3 slots: the reader took %llu records",
        (unsigned long long)ring_records_read());

  // a new base while the recorder is idle sets both pointers to 0
  uint32_t status = rd(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_REC_BUSY)), "STATUS 0x%08x: recorder busy with every record written", status);
  ring_setup(kRingOther, 64);
  check(rd(HBD_REG_RING_WR) == 0 && rd(HBD_REG_RING_RD) == 0, "pointers not cleared by a RING_BASE write");
  ring_reader(300);

  // CNT_CLR with five records held in the buffer
  write_set(with(base, {{HBD_REG_RECORD_MODE, 2}}));
  ctrl(HBD_CTRL_APPLY);
  tb_records::hold_write(kHoldB);
  send_frame(frame(n++), back_to_back(100));
  settle();
  wait(400);
  uint32_t inflight = rd(HBD_REG_REC_INFLIGHT);
  check(inflight == 5, "REC_INFLIGHT %u with the write response held, 5 expected", inflight);
  ctrl(HBD_CTRL_CNT_CLR);
  uint32_t made = rd(HBD_REG_CNT_REC_MADE);
  check(made == inflight, "CNT_REC_MADE %u after CNT_CLR with %u records in flight", made, inflight);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  tb_records::hold_write(0);
  drain(100000);
  wait(200);
  uint32_t written = rd(HBD_REG_CNT_REC_WRITTEN);
  made = rd(HBD_REG_CNT_REC_MADE);
  uint32_t dropped = rd(HBD_REG_CNT_REC_OVERFLOW);
  uint32_t failed = rd(HBD_REG_CNT_REC_FAILED);
  inflight = rd(HBD_REG_REC_INFLIGHT);
  check(written == 5 && made == written + dropped + failed + inflight,
        "after the clear: made %u, written %u, overflow %u, failed %u, in flight %u", made, written,
        dropped, failed, inflight);

  send_frame(frame(n++), traffic());
  closing_checks();
}

// CLEARS AGAINST EVENTS ON NEARBY EDGES
// The events of a pixel beat are counted two edges after it, and a clear or
// W1C at that edge leaves them counted. Three stray beats with a clear at
// the second one's count edge leave two counted. Each other event is met by
// a clear from one edge before its count edge to one edge after it, and the
// short line and its DISCARD bit also from the edge of the beat itself. The
// trigger count is met the same way around e0 + L + 1.
void test_spec_clear_edge() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int count_edge = 2;
  const uint32_t clear = HBD_BIT(HBD_CTRL_CNT_CLR);
  auto kept = [count_edge](int edges) { return edges <= count_edge ? 1u : 0u; };
  auto after_stream = [] {
    wait_stream();
    wait(8);
  };
  bring_up();
  load(kImageA, e.image);
  const Set good = case_set(c, &e);
  write_set(good);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], back_to_back(1500));

  // stray beats
  std::vector<Beat> stray(3);
  int tag = send_beats(stray, back_to_back(50));
  wr_at(HBD_REG_CTRL, clear, tag, 0, 1, count_edge);
  after_stream();
  uint32_t strays = rd(HBD_REG_CNT_STRAY);
  check(strays == 2, "CNT_STRAY %u after a clear at the count edge of the second of three stray beats, 2 expected",
        strays);

  // short line
  Beat pulse;
  pulse.user = true;
  pulse.last = true;
  for (int edges = 0; edges <= count_edge + 1; edges++) {
    tag = send_beats({pulse}, back_to_back(50));
    wr_at(HBD_REG_CTRL, clear, tag, 0, 0, edges);
    after_stream();
    uint32_t shorts = rd(HBD_REG_CNT_SHORT);
    check(shorts == kept(edges), "CNT_SHORT %u after a clear %d edges after a short-line discard, %u expected",
          shorts, edges, kept(edges));
  }

  // W1C of DISCARD
  for (int edges = 0; edges <= count_edge + 1; edges++) {
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_DISCARD));
    tag = send_beats({pulse}, back_to_back(50));
    wr_at(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_DISCARD), tag, 0, 0, edges);
    after_stream();
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    check(((irq >> HBD_IRQ_DISCARD) & 1) == kept(edges),
          "IRQ_STATUS 0x%04x after a W1C of DISCARD %d edges after the discarding beat", irq, edges);
  }

  // long line, on beat W/4 - 1 of line 0
  const FramePtr &f = c.frames[1];
  for (int edges = count_edge - 1; edges <= count_edge + 1; edges++) {
    StreamOpts o = back_to_back(50);
    o.lines = 1;
    o.long_line = 0;
    tag = send_frame(f, o);
    wr_at(HBD_REG_CTRL, clear, tag, 0, f->w / 4 - 1, edges);
    after_stream();
    uint32_t longs = rd(HBD_REG_CNT_LONG);
    check(longs == kept(edges), "CNT_LONG %u after a clear %d edges after a long-line discard, %u expected",
          longs, edges, kept(edges));
  }

  // missing line, by a tuser beat after two lines, which is also a short line
  for (int edges = count_edge - 1; edges <= count_edge + 1; edges++) {
    StreamOpts o = back_to_back(0);
    o.lines = 2;
    send_frame(f, o);
    tag = send_beats({pulse}, back_to_back(50));
    wr_at(HBD_REG_CTRL, clear, tag, 0, 0, edges);
    after_stream();
    uint32_t missing = rd(HBD_REG_CNT_MISSING);
    uint32_t shorts = rd(HBD_REG_CNT_SHORT);
    check(missing == kept(edges) && shorts == kept(edges),
          "CNT_MISSING %u and CNT_SHORT %u after a clear %d edges after the tuser beat, %u expected", missing,
          shorts, edges, kept(edges));
  }

  // refused apply, TILES_X above 8
  uint32_t tiles_x = 0;
  for (const auto &r : good)
    if (r.first == HBD_REG_TILES_X) tiles_x = r.second;
  wr(HBD_REG_TILES_X, 9);
  for (int edges = count_edge - 1; edges <= count_edge + 1; edges++) {
    ctrl(HBD_CTRL_APPLY);
    tag = send_beats({pulse}, back_to_back(50));
    wr_at(HBD_REG_CTRL, clear, tag, 0, 0, edges);
    after_stream();
    uint32_t refused = rd(HBD_REG_CNT_APPLY_REF);
    check(refused == kept(edges), "CNT_APPLY_REF %u after a clear %d edges after the tuser beat, %u expected",
          refused, edges, kept(edges));
  }

  // The same with the shadow written at the tuser edge, which delays the
  // apply by a cycle. APB allows no write on the edge after it.
  for (int edges = count_edge; edges <= count_edge + 1; edges++) {
    ctrl(HBD_CTRL_APPLY);
    tag = send_beats({pulse, Beat()}, back_to_back(50));
    wr_at(HBD_REG_TILES_X, 9, tag, 0, 0, 0);
    wr_at(HBD_REG_CTRL, clear, tag, 0, 1, edges - 1);
    after_stream();
    uint32_t refused = rd(HBD_REG_CNT_APPLY_REF);
    check(refused == kept(edges),
          "CNT_APPLY_REF %u after a clear %d edges after a tuser beat that met a shadow write, %u expected", refused,
          edges, kept(edges));
  }
  wr(HBD_REG_TILES_X, tiles_x);

  // accepted frames
  for (int edges = count_edge - 1; edges <= count_edge + 1; edges++) {
    const FramePtr &frame = c.frames[(size_t)(1 + edges) % c.frames.size()];
    tag = send_frame(frame, back_to_back(50));
    wr_at(HBD_REG_CTRL, clear, tag, frame->h - 1, frame->w / 4 - 1, edges);
    after_stream();
    uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
    check(accepted == kept(edges), "CNT_ACCEPTED %u after a clear %d edges after the last beat, %u expected",
          accepted, edges, kept(edges));
  }

  // The specification leaves the edge of a decision open, so the clears
  // above can meet it either way. One more clear after they settle brings
  // CNT_DECIDED back in line with the model.
  settle();
  ctrl(HBD_CTRL_CNT_CLR);

  // Triggers, counted one edge after the trigger time e0 + L. Every frame
  // hits, and every record is dropped so that no write response meets a
  // clear.
  drain(200000);
  ring_setup(kRing, 0);
  write_set(with(good, join(thresholds(kAlwaysHit), {{HBD_REG_RECORD_MODE, 0}})));
  ctrl(HBD_CTRL_APPLY);
  for (int edges = -1; edges <= 1; edges++) {
    const FramePtr &frame = c.frames[(size_t)(2 + edges) % c.frames.size()];
    tag = send_frame(frame, back_to_back(50));
    wr_at(HBD_REG_CTRL, clear, tag, frame->h - 1, frame->w / 4 - 1, (int)build.latency + 1 + edges);
    settle();
    uint32_t triggers = rd(HBD_REG_CNT_TRIGGERS);
    check(triggers == (edges <= 0 ? 1u : 0u), "CNT_TRIGGERS %u after a clear at edge e0 + L + %d, %u expected",
          triggers, 1 + edges, edges <= 0 ? 1u : 0u);
  }
  write_set(good);
  ctrl(HBD_CTRL_APPLY);
  ring_setup(kRing, kRingSlots);
  ring_reader(300);

  send_frame(c.frames[1], traffic());
  closing_checks();
}

// PIXEL LEVELS
// SAT_LEVEL above full scale (narrow pixels only), SAT_LEVEL 0, a pedestal
// at 0xFFFF that empties every tile while every pixel is still saturated,
// and BRIGHT_THR 0. The tile records are compared with the model and with
// the values the rules give.
void test_spec_pixels() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const FramePtr sat_frame = c.frames[(size_t)frame_index(c, "saturated_tile")];
  bring_up();
  onnx_register(e);
  load(kImageA, e.image);
  const Set good = case_set(c, &e);
  write_set(good);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], traffic());
  settle();

  enum { NONE, NO_SAT, ALL_SAT, EMPTY };
  struct Step {
    const char *what;
    Set changes;
    FramePtr frame;
    int expect;
  };
  std::vector<Step> steps;
  if (build.pixel_w < 16)
    steps.push_back({"SAT_LEVEL above full scale", {{HBD_REG_SAT_LEVEL, 1u << build.pixel_w}}, sat_frame, NO_SAT});
  else
    info("SAT_LEVEL above full scale not tried: PIXEL_W 16 leaves no 16-bit level above it");
  steps.push_back({"SAT_LEVEL 0", {{HBD_REG_SAT_LEVEL, 0}}, c.frames[1], ALL_SAT});
  steps.push_back({"PEDESTAL 0xFFFF", {{HBD_REG_PEDESTAL, 0xFFFF}, {HBD_REG_SAT_LEVEL, 0}}, c.frames[2], EMPTY});
  steps.push_back({"BRIGHT_THR 0", {{HBD_REG_BRIGHT_THR, 0}}, c.frames[3], NONE});
  steps.push_back({"the case's set", {}, c.frames[4], NONE});

  struct Expect {
    uint32_t frame = 0;
    int kind = NONE;
    const char *what = "";
    int records = 0;
  };
  auto current = std::make_shared<Expect>();
  on_record([current](const Record &r) {
    if (!r.okay || rec_type(r) != 1 || r.w[1] != current->frame) return;
    current->records++;
    int32_t area_sat = (int32_t)r.w[16 + 15];
    int32_t peak = (int32_t)r.w[16 + 16];
    uint32_t fflags = r.w[6];
    if (current->kind == NO_SAT) check(area_sat == 0, "%s: AREA_SAT %d", current->what, area_sat);
    if (current->kind == ALL_SAT || current->kind == EMPTY)
      check(area_sat == 1 << 22, "%s: AREA_SAT %d, one expected", current->what, area_sat);
    if (current->kind == EMPTY) {
      const uint32_t empty_flags = 0x01EE3FFFu;  // slots 0 to 13, 17 to 19 and 21 to 24
      check((fflags & ~HBD_BIT(20)) == empty_flags && peak == 0 && r.w[16 + 14] == 0,
            "%s: FFLAGS 0x%08x, PEAK %d, AREA_B %d", current->what, fflags, peak, (int32_t)r.w[16 + 14]);
    }
  });

  const int tiles = (int)(c.set.at("tiles_x") * c.set.at("tiles_y"));
  for (const auto &s : steps) {
    write_set(with(good, s.changes));
    ctrl(HBD_CTRL_APPLY);
    int tag = send_frame(s.frame, traffic());
    wait_for([tag] { return frame_number(tag) != 0; }, 2000000, "a frame to start");
    current->frame = frame_number(tag);
    current->kind = s.expect;
    current->what = s.what;
    current->records = 0;
    settle();
    drain(200000);
    check(current->records == tiles, "%s: %d tile records, %d expected", s.what, current->records, tiles);
  }
  closing_checks();
}

// INJECTION RULES
// Mode 0 with no frame triggering still writes a frame record for every
// injected frame. INJ_TILES 0 is refused and leaves INJ_STATUS as it was.
// One frame of 64 vectors in mode 2 under a slow write channel must drop no
// record, because vectors wait for buffer space.
void test_spec_inject() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  bring_up();
  load(kImageA, e.image);
  const Set good = case_set(c, &e);
  write_set(good);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], traffic());
  settle();

  std::vector<uint8_t> vectors;
  while (vectors.size() < 64 * 128) vectors.insert(vectors.end(), c.inject.begin(), c.inject.end());
  vectors.resize(64 * 128);
  mem_put(kInject, vectors);
  wr(HBD_REG_INJ_ADDR, kInject);

  uint64_t frame_records = 0, tile_records = 0;
  uint32_t injected_model = 0;
  on_record([&frame_records, &tile_records, &injected_model](const Record &r) {
    if (!r.okay || !(rec_flags(r) & 1)) return;
    if (!injected_model) injected_model = r.w[4];
    if (rec_type(r) == 2) frame_records++;
    if (rec_type(r) == 1) tile_records++;
  });

  // mode 0, no injected frame hits, and a swap that the first injected
  // frame takes
  load(kImageB, c.ens[1].image);
  write_set(join(thresholds(kNeverHit), {{HBD_REG_RECORD_MODE, 0}}));
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
  wr(HBD_REG_INJ_FRAMES, 2);
  wr(HBD_REG_INJ_TILES, 4);
  ctrl(HBD_CTRL_INJECT);
  wait_inject(400000);
  drain(200000);
  check(frame_records == 2 && tile_records == 0,
        "mode 0 injection: %llu frame and %llu tile records, 2 frame records expected",
        (unsigned long long)frame_records, (unsigned long long)tile_records);
  check(injected_model == c.ens[1].model_id, "injected frames scored under model %u, the swapped-in %u expected",
        injected_model, c.ens[1].model_id);
  rd(HBD_REG_MODEL_ID0);
  rd(HBD_REG_MODEL_ID1);

  // INJ_TILES 0 refused
  uint32_t before = rd(HBD_REG_INJ_STATUS);
  wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_INJ_ERR));
  wr(HBD_REG_INJ_TILES, 0);
  ctrl(HBD_CTRL_INJECT);
  wait(8);
  uint32_t status = rd(HBD_REG_STATUS);
  uint32_t irq = rd(HBD_REG_IRQ_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_INJ_ACTIVE)) && (irq & HBD_BIT(HBD_IRQ_INJ_ERR)) &&
            rd(HBD_REG_INJ_STATUS) == before,
        "INJ_TILES 0: STATUS 0x%08x, IRQ_STATUS 0x%04x", status, irq);

  // 64 vectors in mode 2 with a slow write channel
  BusConfig slow;
  slow.aw = 0.3;
  slow.w = 0.3;
  slow.wr_lat_min = 30;
  slow.wr_lat_max = 90;
  bus(slow);
  write_set(join(thresholds(kAlwaysHit), {{HBD_REG_RECORD_MODE, 2}}));
  ctrl(HBD_CTRL_APPLY);
  uint32_t dropped = rd(HBD_REG_CNT_REC_OVERFLOW);
  frame_records = 0;
  tile_records = 0;
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 64);
  ctrl(HBD_CTRL_INJECT);
  wait_inject(2000000);
  drain(400000);
  bus(BusConfig());
  check(rd(HBD_REG_CNT_REC_OVERFLOW) == dropped, "64 injected vectors: records dropped for buffer space");
  check(frame_records == 1 && tile_records == 64, "64 injected vectors: %llu frame and %llu tile records",
        (unsigned long long)frame_records, (unsigned long long)tile_records);

  write_set(good);
  ctrl(HBD_CTRL_APPLY);
  send_frame(c.frames[1], traffic());
  closing_checks();
}


// REQUESTS THAT MEET
// Writes landing on or one edge after a frame's tuser beat (an apply, a
// shadow register, an injection request), a load whose reads share the
// master with an injection, and a clear-persistence frame discarded after
// its first band.
void test_spec_meet() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int scenes = scene_frames(c);
  const int tile = 1 << c.set.at("tile_log2");
  auto frame = [&c, scenes](int i) { return c.frames[(size_t)(i % scenes)]; };
  bring_up();
  load(kImageA, e.image);
  const Set miss = with(case_set(c, &e), join(thresholds(kNeverHit), {{HBD_REG_RECORD_MODE, 1}}));
  const Set hit = with(miss, thresholds(kAlwaysHit));
  write_set(miss);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(frame(0), traffic());
  settle();

  // an apply one edge after the tuser waits for the next frame
  uint64_t before = triggers_expected();
  write_set(hit);
  int f1 = send_frame(frame(1), back_to_back(300));
  send_frame(frame(2), back_to_back(300));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY), f1, 0, 0, 1);
  settle();
  check(triggers_expected() == before + 1, "apply one edge after the tuser: %llu triggers expected, 1 wanted",
        (unsigned long long)(triggers_expected() - before));

  // a shadow write on the tuser edge that takes the apply is part of the
  // set, one an edge later is not
  ctrl(HBD_CTRL_APPLY);
  int f3 = send_frame(frame(3), back_to_back(300));
  wr_at(HBD_REG_TRIG_WIDTH, 9, f3, 0, 0, 0);
  settle();
  check(rd(HBD_LIVE(HBD_REG_TRIG_WIDTH)) == 9, "TRIG_WIDTH written on the tuser edge not applied");
  ctrl(HBD_CTRL_APPLY);
  int f4 = send_frame(frame(4), back_to_back(300));
  wr_at(HBD_REG_TRIG_WIDTH, 2, f4, 0, 0, 1);
  settle();
  check(rd(HBD_LIVE(HBD_REG_TRIG_WIDTH)) == 9, "TRIG_WIDTH written after the tuser edge applied");
  rd(HBD_REG_TRIG_WIDTH);

  // an injection request on the tuser edge drops that frame
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 4);
  uint32_t drops = rd(HBD_REG_CNT_INJ_DROP);
  int f5 = send_frame(frame(5), back_to_back(300));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), f5, 0, 0, 0);
  wait_inject(400000);
  wait_stream();
  check(rd(HBD_REG_CNT_INJ_DROP) == drops + 1, "frame starting on the edge of the injection request not dropped");
  send_frame(frame(6), traffic());
  settle();

  // a load and an injection share the read master
  mem_put(kImageB, c.ens[1].image);
  wr(HBD_REG_MODEL_ADDR, kImageB);
  wr(HBD_REG_MODEL_LEN, (uint32_t)c.ens[1].image.size());
  wr(HBD_REG_INJ_FRAMES, 2);
  wr(HBD_REG_INJ_TILES, 16);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD) | HBD_BIT(HBD_CTRL_INJECT));
  bool loading = true, injecting = true;
  uint64_t start = now();
  while ((loading || injecting) && now() - start < 2000000) {
    wait(32);
    uint32_t st = rd_raw(HBD_REG_STATUS);
    if (loading && !(st & HBD_BIT(HBD_STAT_LOAD_BUSY))) {
      hbd_ref_load_done(model(), last_access_edge());
      loading = false;
    }
    if (injecting && !(st & HBD_BIT(HBD_STAT_INJ_ACTIVE))) {
      hbd_ref_inject_done(model(), last_access_edge());
      injecting = false;
    }
  }
  check(!loading && !injecting, "load or injection still running after %llu cycles",
        (unsigned long long)(now() - start));
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);
  rd(HBD_REG_LOAD_STATUS);
  rd(HBD_REG_INJ_STATUS);
  rd(HBD_REG_MODEL_ID1);

  // k = n = 2 with every frame hitting. The first pixel frame after an
  // injection carries the clear and is discarded after its first band, so
  // the next frame finds persistence empty and only the one after triggers.
  write_set(with(hit, {{HBD_REG_PERSIST, persist(2, 2)}}));
  ctrl(HBD_CTRL_APPLY);
  send_frame(frame(7), traffic());
  settle();
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 4);
  ctrl(HBD_CTRL_INJECT);
  wait_inject(400000);
  StreamOpts cut = back_to_back(300);
  cut.short_line = tile + 3;
  cut.short_beat = 2;
  send_frame(frame(0), cut);
  before = triggers_expected();
  send_frame(frame(1), back_to_back(300));
  settle();
  check(triggers_expected() == before, "first frame after a discarded clear-persistence frame expected to trigger");
  send_frame(frame(2), traffic());
  settle();
  check(triggers_expected() == before + 1, "second frame after the discarded clear frame not expected to trigger");
  closing_checks();
}

}  // namespace tb
