#include <cstdint>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "tb_env.h"

using namespace tb;

namespace tb_records {
void hold_write(int channels);
}

namespace tb_rules2 {

namespace {

// MEMORY MAP
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kImageC = 0x00200000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kInjectOther = 0x00480000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;
const uint32_t kAlwaysHit = 0x80000000u;
const uint32_t kNeverHit = 0x7FFFFFFFu;
const int kHoldB = 4;

// A read that completes at edge a shows what the registers held after edge
// a - 2, the cycle of its setup phase.
const int kReadLag = 1;

// SOFTWARE STEPS
std::string case_name(const std::string &suffix) {
  const char *prefix = build.tile_max == 64     ? "top_small_"
                       : build.tile_max == 256  ? "top_middle_"
                       : build.tile_max == 1024 ? "top_large_"
                                                : "top_default_";
  return prefix + suffix;
}

void bring_up(uint32_t ring_slots = kRingSlots) {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00050000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000006u);
  ctrl(HBD_CTRL_TS_LOAD);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  if (ring_slots) {
    ring_setup(kRing, ring_slots);
    ring_reader(300);
  }
}

bool status_bit(int bit) { return (rd_raw(HBD_REG_STATUS) & HBD_BIT(bit)) != 0; }

void wait_load() {
  uint64_t start = now();
  wait(16);
  while (status_bit(HBD_STAT_LOAD_BUSY)) {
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

void point_load(uint32_t addr, const std::vector<uint8_t> &image) {
  mem_put(addr, image);
  wr(HBD_REG_MODEL_ADDR, addr);
  wr(HBD_REG_MODEL_LEN, (uint32_t)image.size());
}

void load(uint32_t addr, const std::vector<uint8_t> &image) {
  point_load(addr, image);
  ctrl(HBD_CTRL_LOAD);
  wait_load();
}

void wait_inject() {
  uint64_t start = now();
  wait(16);
  while (status_bit(HBD_STAT_INJ_ACTIVE)) {
    if (now() - start > 2000000) {
      check(false, "injection still active after %llu cycles", (unsigned long long)(now() - start));
      return;
    }
    wait(64);
  }
  hbd_ref_inject_done(model(), last_access_edge());
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);
  rd(HBD_REG_INJ_STATUS);
}

// A load and an injection running together, each told to the model when
// its STATUS bit falls
void wait_load_and_inject() {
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
}

void set_injection(uint32_t addr, uint32_t frames, uint32_t tiles) {
  wr(HBD_REG_INJ_ADDR, addr);
  wr(HBD_REG_INJ_FRAMES, frames);
  wr(HBD_REG_INJ_TILES, tiles);
}

long case_value(const Case &c, const char *key) {
  auto p = c.set.find(key);
  return p == c.set.end() ? 0L : p->second;
}

// The case's set with k = n = 1. thr replaces every class threshold when it
// is not zero.
void write_set(const Case &c, const Ensemble &e, uint32_t thr, uint32_t record_mode, uint32_t trig_width = 4) {
  wr(HBD_REG_FRAME_W, (uint32_t)c.width);
  wr(HBD_REG_FRAME_H, (uint32_t)c.height);
  wr(HBD_REG_TILE_LOG2, (uint32_t)case_value(c, "tile_log2"));
  wr(HBD_REG_GRID_X0, (uint32_t)case_value(c, "grid_x0"));
  wr(HBD_REG_GRID_Y0, (uint32_t)case_value(c, "grid_y0"));
  wr(HBD_REG_TILES_X, (uint32_t)case_value(c, "tiles_x"));
  wr(HBD_REG_TILES_Y, (uint32_t)case_value(c, "tiles_y"));
  wr(HBD_REG_PEDESTAL, (uint32_t)case_value(c, "pedestal"));
  wr(HBD_REG_SAT_LEVEL, (uint32_t)case_value(c, "sat_level"));
  wr(HBD_REG_BRIGHT_THR, (uint32_t)case_value(c, "bright_thr"));
  for (uint32_t i = 0; i < 4; i++) wr(HBD_REG_CLASS_THR0 + 4u * i, thr ? thr : (uint32_t)e.thr[i]);
  wr(HBD_REG_PERSIST, 1u << HBD_PERSIST_K_LSB | 1u << HBD_PERSIST_N_LSB);
  wr(HBD_REG_RECORD_MODE, record_mode);
  wr(HBD_REG_TRIG_WIDTH, trig_width);
}

void start_case(const Case &c, const Ensemble &e, uint32_t thr, uint32_t record_mode) {
  load(kImageA, e.image);
  write_set(c, e, thr, record_mode);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
}

// One band of two tiles of 64, for tests that time events against a frame's
// last beat.
const int kSmallW = 128;
const int kSmallH = 64;

void small_set(uint32_t record_mode) {
  wr(HBD_REG_FRAME_W, kSmallW);
  wr(HBD_REG_FRAME_H, kSmallH);
  wr(HBD_REG_TILE_LOG2, 6);
  wr(HBD_REG_GRID_X0, 0);
  wr(HBD_REG_GRID_Y0, 0);
  wr(HBD_REG_TILES_X, 2);
  wr(HBD_REG_TILES_Y, 1);
  wr(HBD_REG_RECORD_MODE, record_mode);
}

FramePtr crop(const FramePtr &f, int w, int h) {
  auto out = std::make_shared<Frame>();
  out->w = w;
  out->h = h;
  out->pix.resize((size_t)w * (size_t)h);
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++)
      out->pix[(size_t)y * (size_t)w + (size_t)x] = f->pix[(size_t)(y % f->h) * (size_t)f->w + (size_t)(x % f->w)];
  return out;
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

// A tuser beat with tlast: a frame start that a short line discards at once.
Beat pulse() {
  Beat b;
  b.user = true;
  b.last = true;
  return b;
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

void settle() {
  wait_stream();
  wait(build.latency + 300);
}

void wait_started(int tag) {
  wait_for([tag] { return frame_number(tag) != 0; }, 20000000, "a frame to start");
}

void wait_until(uint64_t edge) {
  if (edge > now()) wait(edge - now());
}

// A read with an idle bus completes two edges after it is issued.
uint32_t read_at(uint32_t addr, uint64_t edge) {
  if (edge < now() + 2) {
    check(false, "read of 0x%03x planned for edge %llu cannot complete before edge %llu", addr,
          (unsigned long long)edge, (unsigned long long)(now() + 2));
    return 0;
  }
  wait_until(edge - 2);
  uint32_t v = rd_raw(addr);
  check(last_access_edge() == edge, "read of 0x%03x completed at edge %llu, %llu planned", addr,
        (unsigned long long)last_access_edge(), (unsigned long long)edge);
  return v;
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

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }
int bank_state(uint32_t status, int bank) { return (int)(status >> (HBD_STAT_BANK0_LSB + 4 * bank) & 7); }
uint32_t cause(uint32_t load_status) { return load_status & 0xFu; }
uint32_t target(uint32_t load_status) { return load_status >> HBD_LOAD_BANK_BIT & 1u; }

void closing_checks() {
  settle();
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  static const uint32_t regs[] = {HBD_REG_STATUS,     HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM,  HBD_REG_MODEL_ID0,
                                  HBD_REG_MODEL_ID1,  HBD_REG_RING_WR,    HBD_REG_RING_RD,
                                  HBD_REG_REC_INFLIGHT};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
}

// Records of injected frames since the hook was last cleared
struct InjectedRecords {
  int tiles = 0;
  int frames = 0;
  uint32_t model_id = 0;
  uint32_t first_addr_word = 0;
};

std::shared_ptr<InjectedRecords> watch_injected() {
  auto seen = std::make_shared<InjectedRecords>();
  on_record([seen](const Record &r) {
    if (!r.okay || !(rec_flags(r) & 1)) return;
    if (rec_type(r) == 1) seen->tiles++;
    if (rec_type(r) == 2) {
      seen->frames++;
      seen->model_id = r.w[4];
    }
  });
  return seen;
}

}  // namespace

// APB READ TIMING
// A read returns what the register held in its setup phase. A stray beat at
// edge e is counted at edge e + 2, so a CNT_STRAY read completing at e + 3
// must not show it and one completing at e + 4 must. IRQ_STATUS.DISCARD of a
// short-line pulse is read the same way. The timestamp is loaded and read at
// the next access and up to three edges later, each time so that its setup
// cycle falls on the edges around a carry into bit 32. TS_LO must give the
// counter of that cycle and TS_HI the upper half latched in the same cycle,
// although the counter has carried by the time TS_HI is read.
void test_rules2_read_edge() {
  bring_up(0);

  for (int k = 0; k <= 3; k++) {
    uint32_t before = rd_raw(HBD_REG_CNT_STRAY);
    int tag = send_beats({Beat()}, back_to_back(0));
    wait_for([tag] { return last_beat_edge(tag) != 0; }, 1000, "a stray beat");
    uint64_t count_edge = last_beat_edge(tag) + 2;
    uint32_t v = read_at(HBD_REG_CNT_STRAY, count_edge + (uint64_t)k);
    bool seen = v == before + 1;
    check(seen == (k >= 1 + kReadLag),
          "CNT_STRAY read completing %d edges after the stray beat's count edge: %u, %s expected", k, v,
          k >= 1 + kReadLag ? "counted" : "not yet counted");
    wait(8);
  }

  for (int k = 0; k <= 3; k++) {
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_DISCARD));
    wait(4);
    int tag = send_beats({pulse()}, back_to_back(0));
    wait_for([tag] { return last_beat_edge(tag) != 0; }, 1000, "a short-line pulse");
    uint64_t count_edge = last_beat_edge(tag) + 2;
    uint32_t v = read_at(HBD_REG_IRQ_STATUS, count_edge + (uint64_t)k);
    bool seen = (v >> HBD_IRQ_DISCARD & 1) != 0;
    check(seen == (k >= 1 + kReadLag),
          "IRQ_STATUS read completing %d edges after a discard's count edge: 0x%04x, DISCARD %s expected", k, v,
          k >= 1 + kReadLag ? "set" : "still clear");
    wait(8);
  }
  rd(HBD_REG_CNT_STRAY);
  rd(HBD_REG_CNT_SHORT);
  rd(HBD_REG_IRQ_STATUS);

  const uint64_t carry = 8ull << 32;
  for (int d = 0; d <= 3; d++) {
    for (int j = -2; j <= 1; j++) {
      const uint64_t shown = carry + (uint64_t)(int64_t)j;
      const uint64_t loaded = shown - (uint64_t)d;
      wr(HBD_REG_TS_LOAD_LO, (uint32_t)loaded);
      wr(HBD_REG_TS_LOAD_HI, (uint32_t)(loaded >> 32));
      ctrl(HBD_CTRL_TS_LOAD);
      const uint64_t e = last_access_edge();
      const uint64_t a = e + 2 + (uint64_t)d;
      uint32_t lo = read_at(HBD_REG_TS_LO, a);
      uint32_t hi = rd_raw(HBD_REG_TS_HI);
      uint64_t got = (uint64_t)hi << 32 | lo;
      uint64_t want = loaded + (a - 1 - (uint64_t)kReadLag - e);
      check(got == want,
            "TS_LO read at edge e + %d after TS_LOAD of 0x%016llx at edge e, then TS_HI: 0x%016llx, 0x%016llx expected",
            2 + d, (unsigned long long)loaded, (unsigned long long)got, (unsigned long long)want);
    }
  }
  const uint64_t below = carry - 1;
  wr(HBD_REG_TS_LOAD_LO, (uint32_t)below);
  wr(HBD_REG_TS_LOAD_HI, (uint32_t)(below >> 32));
  ctrl(HBD_CTRL_TS_LOAD);
  uint32_t lo = rd_raw(HBD_REG_TS_LO);
  wait(200);
  uint32_t hi = rd_raw(HBD_REG_TS_HI);
  check(lo == 0xFFFFFFFFu && hi == 7, "TS_LO 0x%08x, then TS_HI %u 200 cycles later, 0xffffffff and the latched 7 expected",
        lo, hi);
  rd(HBD_REG_STATUS);
}

// APPLY AT AN INJECTED FRAME START
// A pixel frame is open when an injection request and then a shadow set
// with CTRL.APPLY are written. A short-line pulse right behind the frame is
// dropped for the injection, and it must take no apply: a STATUS read just
// after its count edge still shows APPLY_PEND, CNT_APPLY_REF is unchanged,
// and CNT_DECIDED shows that the open frame has not been decided, so no
// injected frame can have started. The first injected frame then takes the
// apply. The first round applies a valid set that turns on record mode 2,
// and the injected frame writes its tile records. The second applies a set
// with TILES_X 9, which the injected frame refuses. APPLY_PEND clears in
// both cases.
void test_rules2_apply_inject() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int tiles = 4;
  bring_up();
  start_case(c, e, kNeverHit, 1);
  send_frame(c.frames[0], traffic());
  settle();
  mem_put(kInject, c.inject);
  set_injection(kInject, 1, (uint32_t)tiles);
  auto seen = watch_injected();

  for (int round = 0; round < 2; round++) {
    const bool valid = round == 0;
    const uint32_t refusals = rd(HBD_REG_CNT_APPLY_REF);
    const uint32_t drops = rd(HBD_REG_CNT_INJ_DROP);
    const uint32_t decided = rd(HBD_REG_CNT_DECIDED);
    seen->tiles = seen->frames = 0;

    const uint64_t base = beats_transferred();
    int frame = send_frame(c.frames[(size_t)round + 1], back_to_back(2));
    int dropped = send_beats({pulse()}, back_to_back(200));
    wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), frame, 2, 0, 0);
    if (valid) {
      write_set(c, e, kAlwaysHit, 2, 9);
    } else {
      wr(HBD_REG_RECORD_MODE, 1);
      wr(HBD_REG_TILES_X, 9);
    }
    ctrl(HBD_CTRL_APPLY);
    check(beats_transferred() - base < (uint64_t)(c.width / 4 * c.height),
          "round %d: the pixel frame ended before the apply was written", round);

    wait_for([dropped] { return last_beat_edge(dropped) != 0; }, 400000, "the pulse behind the frame");
    const uint64_t q = last_beat_edge(dropped);
    uint32_t status = read_at(HBD_REG_STATUS, q + 4);
    uint32_t now_drops = rd_raw(HBD_REG_CNT_INJ_DROP);
    uint32_t now_refusals = rd_raw(HBD_REG_CNT_APPLY_REF);
    uint32_t now_decided = rd_raw(HBD_REG_CNT_DECIDED);
    check(now_decided == decided,
          "round %d: the open frame was decided %llu edges after its last beat, before the probe of the pulse",
          round, (unsigned long long)(now() - last_beat_edge(frame)));
    check(now_drops == drops + 1, "round %d: pulse behind the frame not counted as dropped (CNT_INJ_DROP %u)", round,
          now_drops - drops);
    check((status & HBD_BIT(HBD_STAT_APPLY_PEND)) && (status & HBD_BIT(HBD_STAT_INJ_ACTIVE)) &&
              now_refusals == refusals,
          "round %d: after the dropped pulse STATUS 0x%08x and CNT_APPLY_REF +%u, APPLY_PEND and INJ_ACTIVE with no "
          "refusal expected",
          round, status, now_refusals - refusals);

    wait_inject();
    drain(200000);
    status = rd(HBD_REG_STATUS);
    uint32_t live_mode = rd(HBD_LIVE(HBD_REG_RECORD_MODE));
    uint32_t live_tiles_x = rd(HBD_LIVE(HBD_REG_TILES_X));
    check(!(status & HBD_BIT(HBD_STAT_APPLY_PEND)), "round %d: APPLY_PEND still set after the injected frame", round);
    check(rd(HBD_REG_CNT_APPLY_REF) == refusals + (valid ? 0u : 1u), "round %d: CNT_APPLY_REF off", round);
    check(live_mode == 2 && live_tiles_x == (uint32_t)case_value(c, "tiles_x"),
          "round %d: live RECORD_MODE %u and TILES_X %u", round, live_mode, live_tiles_x);
    check(seen->frames == 1 && seen->tiles == tiles, "round %d: %d frame and %d tile records of the injected frame",
          round, seen->frames, seen->tiles);
    if (!valid) check(rd(HBD_REG_IRQ_STATUS) & HBD_BIT(HBD_IRQ_APPLY_ERR), "IRQ_APPLY_ERR not raised");
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_APPLY_ERR));
  }

  wr(HBD_REG_TILES_X, (uint32_t)case_value(c, "tiles_x"));
  ctrl(HBD_CTRL_APPLY);
  send_frame(c.frames[3], traffic());
  closing_checks();
}

// SEVERAL CTRL BITS IN ONE WRITE
// Each bit must act as it would alone at the same edge. CNT_CLR, TS_LOAD,
// HIST_CLR and APPLY together: counters read 0, the timestamp holds the
// loaded value from the next cycle, and the next frame carries HIST_RESET,
// the applied trigger width and a timestamp counted from the load. LOAD and
// SWAP together: the load targets the bank that is not LIVE, so the next
// frame keeps the LIVE model and the swap waits for the load. INJECT, APPLY
// and SWAP with a READY bank: the injected frame takes both. Then all seven
// bits while a load of a bad image runs: the command is refused with cause
// 7, the injection runs under the applied set, the swap stays pending
// because no bank becomes READY, and the refusal is counted after the clear.
void test_rules2_ctrl_bits() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &a = c.ens[0];
  const Ensemble &b = c.ens[1];
  bring_up();
  start_case(c, a, 0, 1);
  send_frame(c.frames[0], traffic());
  settle();
  drain(200000);

  struct FrameSeen {
    uint32_t frame = 0;
    uint32_t flags = 0;
    uint32_t model_id = 0;
    uint64_t ts = 0;
    int records = 0;
  };
  auto watch = std::make_shared<FrameSeen>();
  on_record([watch](const Record &r) {
    if (!r.okay || rec_type(r) != 2 || r.w[1] != watch->frame) return;
    watch->records++;
    watch->flags = rec_flags(r);
    watch->model_id = r.w[4];
    watch->ts = (uint64_t)r.w[3] << 32 | r.w[2];
  });
  auto pixel_frame = [&c, watch](int index) {
    watch->records = 0;
    int tag = send_frame(c.frames[(size_t)index], back_to_back(300));
    wait_started(tag);
    watch->frame = frame_number(tag);
    settle();
    drain(200000);
    check(watch->records == 1, "frame %u: %d frame records", watch->frame, watch->records);
    return tag;
  };

  // CNT_CLR, TS_LOAD, HIST_CLR and APPLY
  const uint64_t loaded = 0x0000012345600000ull;
  wr(HBD_REG_TS_LOAD_LO, (uint32_t)loaded);
  wr(HBD_REG_TS_LOAD_HI, (uint32_t)(loaded >> 32));
  wr(HBD_REG_TRIG_WIDTH, 6);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_CNT_CLR) | HBD_BIT(HBD_CTRL_TS_LOAD) | HBD_BIT(HBD_CTRL_HIST_CLR) |
                       HBD_BIT(HBD_CTRL_APPLY));
  const uint64_t e = last_access_edge();
  uint32_t lo = rd_raw(HBD_REG_TS_LO);
  uint32_t hi = rd_raw(HBD_REG_TS_HI);
  check(((uint64_t)hi << 32 | lo) == loaded, "timestamp 0x%08x%08x read right behind CTRL with TS_LOAD, 0x%016llx expected",
        hi, lo, (unsigned long long)loaded);
  for (uint32_t r = HBD_REG_CNT_ACCEPTED; r <= HBD_REG_CNT_DECIDED; r += 4)
    check(rd(r) == 0, "counter 0x%03x not cleared by a CTRL write with four bits", r);
  uint32_t status = rd(HBD_REG_STATUS);
  check((status & HBD_BIT(HBD_STAT_HIST_PEND)) && (status & HBD_BIT(HBD_STAT_APPLY_PEND)),
        "STATUS 0x%08x after CNT_CLR, TS_LOAD, HIST_CLR and APPLY", status);
  int tag = pixel_frame(1);
  const uint64_t start = last_beat_edge(tag) - (uint64_t)(c.width / 4 * c.height - 1);
  check((watch->flags & 0x10) && watch->model_id == a.model_id, "frame after four CTRL bits: flags 0x%02x, model %u",
        watch->flags, watch->model_id);
  check(watch->ts == loaded + (start - e), "frame timestamp 0x%016llx, 0x%016llx expected from the load",
        (unsigned long long)watch->ts, (unsigned long long)(loaded + (start - e)));
  check(rd(HBD_LIVE(HBD_REG_TRIG_WIDTH)) == 6, "TRIG_WIDTH not applied");

  // LOAD and SWAP
  point_load(kImageB, b.image);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD) | HBD_BIT(HBD_CTRL_SWAP));
  pixel_frame(2);
  status = rd_raw(HBD_REG_STATUS);
  check(watch->model_id == a.model_id && (status & HBD_BIT(HBD_STAT_SWAP_PEND)),
        "frame started during the load: model %u, STATUS 0x%08x, the LIVE model and a pending swap expected",
        watch->model_id, status);
  wait_load();
  check(target(rd(HBD_REG_LOAD_STATUS)) == 1, "load with SWAP in the same write did not target bank 1");
  pixel_frame(3);
  check(watch->model_id == b.model_id, "frame after the load: model %u, %u expected", watch->model_id, b.model_id);
  rd(HBD_REG_STATUS);

  // INJECT, APPLY and SWAP with bank 0 READY
  load(kImageA, a.image);
  mem_put(kInject, c.inject);
  set_injection(kInject, 1, 4);
  auto seen = watch_injected();
  wr(HBD_REG_RECORD_MODE, 2);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT) | HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
  wait_inject();
  drain(200000);
  status = rd(HBD_REG_STATUS);
  check(seen->frames == 1 && seen->tiles == 4 && seen->model_id == a.model_id,
        "injection with APPLY and SWAP: %d frame and %d tile records under model %u", seen->frames, seen->tiles,
        seen->model_id);
  check(!(status & (HBD_BIT(HBD_STAT_APPLY_PEND) | HBD_BIT(HBD_STAT_SWAP_PEND))) && bank_state(status, 0) == 3,
        "STATUS 0x%08x after the injected frame took the apply and the swap", status);

  // every bit, with a load of an image with a bad CRC running
  std::vector<uint8_t> bad = b.image;
  bad[bad.size() - 16] ^= 0x01;
  point_load(kImageB, bad);
  ctrl(HBD_CTRL_LOAD);
  wait(20);
  const uint64_t again = 0x0000000400000000ull;
  wr(HBD_REG_TS_LOAD_LO, (uint32_t)again);
  wr(HBD_REG_TS_LOAD_HI, (uint32_t)(again >> 32));
  wr(HBD_REG_RECORD_MODE, 1);
  seen->frames = seen->tiles = 0;
  wr(HBD_REG_CTRL, 0x7Fu);
  lo = rd_raw(HBD_REG_TS_LO);
  hi = rd_raw(HBD_REG_TS_HI);
  check(((uint64_t)hi << 32 | lo) == again, "timestamp 0x%08x%08x after all seven bits, 0x%016llx expected", hi, lo,
        (unsigned long long)again);
  uint32_t load_status = rd_raw(HBD_REG_LOAD_STATUS);
  check(cause(load_status) == 7, "LOAD_STATUS 0x%03x after all seven bits during a load, cause 7 expected",
        load_status);
  wait_load_and_inject();
  drain(200000);
  status = rd(HBD_REG_STATUS);
  load_status = rd(HBD_REG_LOAD_STATUS);
  check(cause(load_status) == 5 && rd(HBD_REG_CNT_LOADS_ERR) == 2 && rd(HBD_REG_CNT_LOADS_OK) == 0,
        "after all seven bits: LOAD_STATUS 0x%03x, the refusal and the CRC failure counted after the clear expected",
        load_status);
  check((status & HBD_BIT(HBD_STAT_SWAP_PEND)) && (status & HBD_BIT(HBD_STAT_HIST_PEND)) &&
            !(status & HBD_BIT(HBD_STAT_APPLY_PEND)) && bank_state(status, 1) == 0,
        "STATUS 0x%08x after all seven bits and the injection", status);
  check(seen->frames == 1 && seen->tiles == 0 && seen->model_id == a.model_id,
        "injection after all seven bits: %d frame and %d tile records under model %u, mode 1 expected", seen->frames,
        seen->tiles, seen->model_id);
  check(rd(HBD_REG_CNT_INJECTED) == 1, "injected frame not counted after the clear");
  pixel_frame(4);
  check((watch->flags & 0x10) && watch->model_id == a.model_id, "pixel frame after all seven bits: flags 0x%02x, model %u",
        watch->flags, watch->model_id);
  closing_checks();
}

// LOAD_STATUS AND INJ_STATUS RIGHT BEHIND A COMMAND
// Both show a command from the edge after its write edge. A read in the
// access right behind CTRL.LOAD still shows the target bank of the command
// before, and the next read the new target. A command refused while a load
// runs shows cause 7 only from the next read. INJ_STATUS keeps the count of
// the last injection in the read right behind an accepted CTRL.INJECT and
// reads 0 in the next.
void test_rules2_status_behind() {
  const Case &c = load_case(case_name("main256"));
  bring_up();
  start_case(c, c.ens[0], 0, 1);
  send_frame(c.frames[0], traffic());
  settle();
  check(target(rd(HBD_REG_LOAD_STATUS)) == 0, "first load did not target bank 0");

  struct Step {
    uint32_t image;
    int from;
    int to;
  };
  const Step steps[] = {{kImageB, 0, 1}, {kImageA, 1, 0}};
  for (const auto &s : steps) {
    point_load(s.image, c.ens[(size_t)s.to].image);
    wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD));
    uint32_t behind = rd_raw(HBD_REG_LOAD_STATUS);
    uint32_t next = rd_raw(HBD_REG_LOAD_STATUS);
    check(target(behind) == (uint32_t)s.from && cause(behind) == 0,
          "LOAD_STATUS 0x%03x right behind CTRL.LOAD, the last command's bank %d expected", behind, s.from);
    check(target(next) == (uint32_t)s.to && cause(next) == 0,
          "LOAD_STATUS 0x%03x one access after CTRL.LOAD, bank %d expected", next, s.to);

    wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD));
    behind = rd_raw(HBD_REG_LOAD_STATUS);
    next = rd_raw(HBD_REG_LOAD_STATUS);
    check(cause(behind) == 0, "LOAD_STATUS 0x%03x right behind a refused CTRL.LOAD, the old cause expected", behind);
    check(cause(next) == 7 && target(next) == (uint32_t)s.to,
          "LOAD_STATUS 0x%03x one access after a refused CTRL.LOAD, cause 7 and bank %d expected", next, s.to);
    wait_load();
    ctrl(HBD_CTRL_SWAP);
    send_frame(c.frames[(size_t)s.to + 1], traffic());
    settle();
    rd(HBD_REG_STATUS);
  }

  mem_put(kInject, c.inject);
  set_injection(kInject, 2, 4);
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  check((rd(HBD_REG_INJ_STATUS) & 0xFFFFu) == 2, "INJ_STATUS not 2 after two injected frames");
  set_injection(kInject, 1, 4);
  wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT));
  uint32_t behind = rd_raw(HBD_REG_INJ_STATUS);
  uint32_t next = rd_raw(HBD_REG_INJ_STATUS);
  check(behind == 2, "INJ_STATUS 0x%08x right behind CTRL.INJECT, the last injection's 2 expected", behind);
  check(next == 0, "INJ_STATUS 0x%08x one access after an accepted CTRL.INJECT, 0 expected", next);
  wait_inject();
  check((rd(HBD_REG_INJ_STATUS) & 0xFFFFu) == 1, "INJ_STATUS not 1 after the second injection");
  send_frame(c.frames[3], traffic());
  closing_checks();
}

// LOAD BUSY AND LATCHED ADDRESSES
// MODEL_ADDR and MODEL_LEN are rewritten while a load runs, and the load
// must still read the image of its command. INJ_ADDR, INJ_FRAMES and
// INJ_TILES are rewritten right after an accepted injection request, which
// must still run its own frames from its own vectors. Then a load into the
// bank that a swap has just made RETIRING waits while the frame before the
// swap still holds it, with LOAD_BUSY set, and a second command then is
// refused with cause 7 and leaves the bank RETIRING. Last, under a steady
// bus, the edge E at which LOAD_BUSY clears is measured from the command,
// and a second command to a different image is written at edges E - 3 to
// E + 1. A command whose write edge is E - 1 reaches the loader in the
// cycle in which the load ends and must be accepted, as must every later
// one. An earlier one must be refused, show cause 7 up to the end of the
// running load, and change neither bank.
void test_rules2_load_busy() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &a = c.ens[0];
  const Ensemble &b = c.ens[1];
  bring_up();
  start_case(c, a, 0, 2);
  send_frame(c.frames[0], traffic());
  settle();

  // MODEL_ADDR and MODEL_LEN during a load
  point_load(kImageB, b.image);
  mem_put(kImageC, a.image);
  ctrl(HBD_CTRL_LOAD);
  wr(HBD_REG_MODEL_ADDR, kImageC);
  wr(HBD_REG_MODEL_LEN, (uint32_t)b.image.size() + 16);
  wait_load();
  check(cause(rd(HBD_REG_LOAD_STATUS)) == 0 && rd(HBD_REG_MODEL_ID1) == b.model_id,
        "load whose MODEL_ADDR and MODEL_LEN were rewritten during it did not load its own image");
  ctrl(HBD_CTRL_LOAD);
  wait_load();
  check(cause(rd(HBD_REG_LOAD_STATUS)) == 4, "the next command did not take the rewritten MODEL_LEN");
  wr(HBD_REG_MODEL_LEN, (uint32_t)a.image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
  check(rd(HBD_REG_MODEL_ID1) == a.model_id, "the next command did not take the rewritten MODEL_ADDR");

  // INJ_ADDR, INJ_FRAMES and INJ_TILES after an accepted request
  std::vector<uint8_t> other = c.inject;
  for (size_t i = 0; i < other.size(); i += 4) other[i] ^= 0x33;
  mem_put(kInject, c.inject);
  mem_put(kInjectOther, other);
  auto seen = watch_injected();
  set_injection(kInject, 2, 3);
  ctrl(HBD_CTRL_INJECT);
  set_injection(kInjectOther, 1, 5);
  wait_inject();
  drain(200000);
  check(seen->frames == 2 && seen->tiles == 6 && (rd(HBD_REG_INJ_STATUS) & 0xFFFFu) == 2,
        "injection with its registers rewritten after the request: %d frame and %d tile records, 2 and 6 expected",
        seen->frames, seen->tiles);
  seen->frames = seen->tiles = 0;
  ctrl(HBD_CTRL_INJECT);
  wait_inject();
  drain(200000);
  check(seen->frames == 1 && seen->tiles == 5, "the next request: %d frame and %d tile records, 1 and 5 expected",
        seen->frames, seen->tiles);

  // a load waiting for a RETIRING bank
  load(kImageB, b.image);
  rd(HBD_REG_STATUS);
  point_load(kImageA, a.image);
  const uint32_t decided = rd(HBD_REG_CNT_DECIDED);
  int before = send_frame(c.frames[1], back_to_back(1));
  int after = send_frame(c.frames[2], back_to_back(300));
  wait_started(before);
  ctrl(HBD_CTRL_SWAP);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD), after, 0, 0, 1);
  rd_raw(HBD_REG_STATUS);
  uint32_t status = rd_raw(HBD_REG_STATUS);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD));
  rd_raw(HBD_REG_LOAD_STATUS);
  uint32_t load_status = rd_raw(HBD_REG_LOAD_STATUS);
  uint32_t status_refused = rd_raw(HBD_REG_STATUS);
  uint32_t now_decided = rd_raw(HBD_REG_CNT_DECIDED);
  check(now_decided == decided, "the frame before the swap was decided before the probe (%u decisions since)",
        now_decided - decided);
  check((status & HBD_BIT(HBD_STAT_LOAD_BUSY)) && bank_state(status, 0) == 4 && bank_state(status, 1) == 3,
        "STATUS 0x%08x after CTRL.LOAD into the RETIRING bank, LOAD_BUSY with bank 0 RETIRING expected", status);
  check(cause(load_status) == 7 && target(load_status) == 0,
        "LOAD_STATUS 0x%03x after a command during the wait, cause 7 expected", load_status);
  check((status_refused & HBD_BIT(HBD_STAT_LOAD_BUSY)) && bank_state(status_refused, 0) == 4 &&
            bank_state(status_refused, 1) == 3,
        "STATUS 0x%08x after the refused command, unchanged banks expected", status_refused);
  wait_load();
  settle();
  check(cause(rd(HBD_REG_LOAD_STATUS)) == 0 && rd(HBD_REG_MODEL_ID0) == a.model_id,
        "load into the RETIRING bank did not complete");

  // command at the edges around the end of a load into bank 0, with bank 1 LIVE
  bus(steady_bus(4));
  settle();
  drain(200000);
  ring_reader_stop();
  wait(400);
  auto first_load = [&b] {
    point_load(kImageB, b.image);
    ctrl(HBD_CTRL_LOAD);
    return last_access_edge();
  };
  const uint32_t busy = HBD_BIT(HBD_STAT_LOAD_BUSY);
  int64_t measured[2];
  for (int phase = 0; phase < 2; phase++) {
    uint64_t w = first_load();
    wait(8);
    uint64_t at = poll_until(HBD_REG_STATUS, [busy](uint32_t v) { return !(v & busy); }, phase, 200000);
    measured[phase] = (int64_t)at - (int64_t)w - 1 - kReadLag;
    hbd_ref_load_done(model(), at);
    rd(HBD_REG_STATUS);
  }
  const int64_t delay = measured[0] < measured[1] ? measured[0] : measured[1];
  check(std::abs(measured[0] - measured[1]) <= 1, "LOAD_BUSY cleared %lld and %lld edges after the command",
        (long long)measured[0], (long long)measured[1]);
  info("LOAD_BUSY clears %lld edges after the command's write edge", (long long)delay);

  for (int j = -3; j <= 1; j++) {
    const uint32_t ok = rd(HBD_REG_CNT_LOADS_OK);
    const uint32_t errors = rd(HBD_REG_CNT_LOADS_ERR);
    const uint64_t w0 = first_load();
    const uint64_t end = w0 + (uint64_t)delay;
    const uint64_t w = end + (uint64_t)(int64_t)j;
    mem_put(kImageC, a.image);
    wr(HBD_REG_MODEL_ADDR, kImageC);
    spawn("load end", [end] {
      wait_until(end - 1);
      hbd_ref_load_done(model(), end - 1);
    });
    wait_until(w - 2);
    ctrl(HBD_CTRL_LOAD);
    check(last_access_edge() == w, "second CTRL.LOAD written at edge %llu, %llu planned",
          (unsigned long long)last_access_edge(), (unsigned long long)w);
    if (j <= -2) {
      uint32_t refused = read_at(HBD_REG_LOAD_STATUS, end + 1);
      uint32_t ended = read_at(HBD_REG_STATUS, end + 3);
      uint32_t result = rd_raw(HBD_REG_LOAD_STATUS);
      check(cause(refused) == 7, "command %d edges from the load end: LOAD_STATUS 0x%03x before the end, cause 7 expected",
            j, refused);
      check(!(ended & busy) && bank_state(ended, 0) == 2 && bank_state(ended, 1) == 3,
            "command %d edges from the load end: STATUS 0x%08x after the end, bank 0 READY and no load expected", j,
            ended);
      check(cause(result) == 0 && target(result) == 0,
            "command %d edges from the load end: LOAD_STATUS 0x%03x after the end, the running load's result expected", j,
            result);
      rd(HBD_REG_STATUS);
    } else {
      uint32_t running = read_at(HBD_REG_STATUS, w + 3);
      uint32_t result = rd_raw(HBD_REG_LOAD_STATUS);
      check((running & busy) && bank_state(running, 0) == 1,
            "command %d edges from the load end: STATUS 0x%08x, the second load running expected", j, running);
      check(cause(result) == 0 && target(result) == 0,
            "command %d edges from the load end: LOAD_STATUS 0x%03x, the first load's result and bank 0 expected", j,
            result);
      wait_load();
    }
    const bool accepted = j >= -1;
    uint32_t id = rd(HBD_REG_MODEL_ID0);
    check(id == (accepted ? a.model_id : b.model_id), "command %d edges from the load end: bank 0 holds model %u", j,
          id);
    check(rd(HBD_REG_CNT_LOADS_OK) == ok + (accepted ? 2u : 1u) && rd(HBD_REG_CNT_LOADS_ERR) == errors + (accepted ? 0u : 1u),
          "command %d edges from the load end: load counters off", j);
  }
  ring_reader(300);
  bus(BusConfig());
  send_frame(c.frames[3], traffic());
  closing_checks();
}

// WRITE RESPONSE AND A RECORD BEING MADE
// One frame record per one-band frame under a steady bus. The write
// response is held while nine records fill the buffer, so the tenth is
// dropped, and the edge at which it is made is measured from its
// CNT_REC_OVERFLOW count edge over two repeats. The same ten frames are then
// sent again with the hold released so that the first response is taken
// from three edges before the tenth record's making edge to two after. A
// response at that edge or later frees room only for later records, so the
// tenth must be dropped as overflow. An earlier one lets it be written.
void test_rules2_write_response() {
  const Case &c = load_case(case_name("main256"));
  bus(steady_bus(4));
  bring_up(0);
  ring_setup(kRing, kRingSlots);
  load(kImageA, c.ens[0].image);
  small_set(1);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  const FramePtr frame = crop(c.frames[0], kSmallW, kSmallH);
  const int beats = kSmallW / 4 * kSmallH;
  send_frame(frame, back_to_back(300));
  settle();
  drain(100000);

  auto response_edge = std::make_shared<uint64_t>(0);
  on_record([response_edge](const Record &r) {
    if (!*response_edge) *response_edge = r.edge;
  });

  // nine records held in the buffer, then the tenth frame up to its last beat
  auto fill = [&frame, beats](int j) -> uint64_t {
    tb_records::hold_write(kHoldB);
    for (int i = 0; i < 9; i++) send_frame(frame, back_to_back(300));
    settle();
    uint32_t held = rd_raw(HBD_REG_REC_INFLIGHT);
    check(held == 9, "offset %d: REC_INFLIGHT %u with the response held, 9 expected", j, held);
    uint64_t base = beats_transferred();
    send_frame(frame, back_to_back(300));
    wait_for([base, beats] { return beats_transferred() >= base + (uint64_t)beats; }, 200000, "a frame's beats");
    return now();
  };

  // edges from the tenth frame's last beat to its dropped record's count edge
  int64_t measured[2];
  for (int phase = 0; phase < 2; phase++) {
    uint32_t before = rd_raw(HBD_REG_CNT_REC_OVERFLOW);
    uint64_t e0 = fill(-9);
    uint64_t at = poll_until(HBD_REG_CNT_REC_OVERFLOW, [before](uint32_t v) { return v != before; }, phase, 4000);
    measured[phase] = (int64_t)at - (int64_t)e0 - 1 - kReadLag;
    // The model makes the record at e0 + L here, so the hold outlasts that.
    wait_until(e0 + build.latency + 50);
    tb_records::hold_write(0);
    settle();
    drain(100000);
  }
  const int64_t counted = measured[0] < measured[1] ? measured[0] : measured[1];
  check(std::abs(measured[0] - measured[1]) <= 1, "dropped record counted %lld and %lld edges after the last beat",
        (long long)measured[0], (long long)measured[1]);
  const int64_t made = counted - 1;
  info("tenth record made %lld edges after its frame's last beat", (long long)made);
  hbd_ref_rec_frame_delay(model(), (uint32_t)made);

  // edges from the release of the response hold to the response
  tb_records::hold_write(kHoldB);
  send_frame(frame, back_to_back(300));
  settle();
  *response_edge = 0;
  const uint64_t released = now();
  tb_records::hold_write(0);
  wait_for([response_edge] { return *response_edge != 0; }, 1000, "the held response");
  const int64_t lead = (int64_t)*response_edge - (int64_t)released;
  info("a write response is taken %lld edges after its hold is released", (long long)lead);
  drain(100000);

  for (int j : {-3, -2, -1, 1, 2, 0}) {
    const uint32_t dropped = rd(HBD_REG_CNT_REC_OVERFLOW);
    const uint32_t written = rd(HBD_REG_CNT_REC_WRITTEN);
    const uint64_t making = fill(j) + (uint64_t)made;
    const uint64_t respond = making + (uint64_t)(int64_t)j;
    *response_edge = 0;
    check(respond >= now() + (uint64_t)lead, "offset %d: response planned too early", j);
    wait_until(respond - (uint64_t)lead);
    tb_records::hold_write(0);
    wait_for([response_edge] { return *response_edge != 0; }, 1000, "the released response");
    check(*response_edge == respond, "offset %d: response taken at edge %llu, %llu planned", j,
          (unsigned long long)*response_edge, (unsigned long long)respond);
    settle();
    drain(100000);
    const bool lost = rd(HBD_REG_CNT_REC_OVERFLOW) == dropped + 1;
    const bool kept = rd(HBD_REG_CNT_REC_WRITTEN) == written + 10;
    if (j >= 0)
      check(lost && !kept, "write response %d edges after the tenth record's making edge: record %s", j,
            kept ? "written" : lost ? "dropped" : "lost without a count");
    else
      check(kept && !lost, "write response %d edges before the tenth record's making edge: record %s", -j,
            kept ? "written" : lost ? "dropped" : "lost without a count");
  }
  hbd_ref_rec_frame_delay(model(), 0);
  bus(BusConfig());
  ring_reader(300);
  closing_checks();
}

// FRAME LENGTH RULE
// An apply whose frame is W * H / 4 beats must be refused when that is not
// above L. The frame sizes span 1,024 to 1,344 beats, so at the large build
// (L = 1,291) 64 x 64 and 64 x 80 break the rule and 68 x 76 (1,292 beats)
// is the shortest frame that keeps it, while every size is valid at the
// other builds. Each apply goes with a one-tile grid and is taken by a
// short-line pulse. A refused apply leaves the live set, counts in
// CNT_APPLY_REF and raises IRQ_APPLY_ERR. A taken one is then scored on a
// frame of its size, and a frame of the earlier size after a refusal.
void test_rules2_frame_length() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  bring_up();
  start_case(c, e, kAlwaysHit, 1);
  send_frame(c.frames[0], traffic());
  settle();

  struct Size {
    uint32_t w;
    uint32_t h;
  };
  const Size sizes[] = {{64, 64}, {64, 80}, {68, 76}, {64, 84}, {256, 256}};
  uint32_t live_w = (uint32_t)c.width, live_h = (uint32_t)c.height;
  int refused_seen = 0;
  for (const auto &s : sizes) {
    const bool valid = (uint64_t)s.w * s.h / 4 > build.latency;
    const uint32_t refusals = rd(HBD_REG_CNT_APPLY_REF);
    const uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_APPLY_ERR));
    wr(HBD_REG_FRAME_W, s.w);
    wr(HBD_REG_FRAME_H, s.h);
    const bool one_tile = s.w < 256;
    wr(HBD_REG_TILES_X, one_tile ? 1u : (uint32_t)case_value(c, "tiles_x"));
    wr(HBD_REG_TILES_Y, one_tile ? 1u : (uint32_t)case_value(c, "tiles_y"));
    ctrl(HBD_CTRL_APPLY);
    send_beats({pulse()}, back_to_back(8));
    wait_stream();
    wait(16);
    uint32_t status = rd(HBD_REG_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t w = rd(HBD_LIVE(HBD_REG_FRAME_W));
    uint32_t h = rd(HBD_LIVE(HBD_REG_FRAME_H));
    check(!(status & HBD_BIT(HBD_STAT_APPLY_PEND)), "%u x %u: APPLY_PEND still set after the frame start", s.w, s.h);
    if (valid) {
      check(rd(HBD_REG_CNT_APPLY_REF) == refusals && !(irq & HBD_BIT(HBD_IRQ_APPLY_ERR)) && w == s.w && h == s.h,
            "%u x %u (%u beats, L = %u): apply refused, live %u x %u", s.w, s.h, s.w * s.h / 4, build.latency, w, h);
      live_w = s.w;
      live_h = s.h;
    } else {
      refused_seen++;
      check(rd(HBD_REG_CNT_APPLY_REF) == refusals + 1 && (irq & HBD_BIT(HBD_IRQ_APPLY_ERR)) && w == live_w &&
                h == live_h,
            "%u x %u (%u beats, L = %u): apply taken, live %u x %u, IRQ_STATUS 0x%04x", s.w, s.h, s.w * s.h / 4,
            build.latency, w, h, irq);
    }

    // a frame of the live size is accepted and scored
    send_frame(crop(c.frames[1], (int)live_w, (int)live_h), back_to_back(300));
    settle();
    check(rd(HBD_REG_CNT_ACCEPTED) == accepted + 1, "%u x %u: a %u x %u frame under the live set not accepted", s.w,
          s.h, live_w, live_h);
    rd(HBD_REG_CNT_DECIDED);
    rd(HBD_REG_CNT_SHORT);
  }
  if (build.latency >= 1024)
    check(refused_seen == 2, "%d frame sizes refused at L = %u, 2 expected", refused_seen, build.latency);
  else
    check(refused_seen == 0, "%d frame sizes refused at L = %u, none expected", refused_seen, build.latency);
  closing_checks();
}

}  // namespace tb_rules2
