#include <cstdint>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace {

// MEMORY MAP
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;
const uint32_t kAlwaysHit = 0x80000000u;

// PROBE WINDOW
// Clears land from two edges before the causing beat to two edges after its
// count edge, which is two edges after the beat.
const int kCountEdge = 2;
const int kFirstEdge = -2;
const int kLastEdge = 4;

uint32_t kept(int edges, int count_edge) { return edges <= count_edge ? 1u : 0u; }

// SOFTWARE STEPS
bool small_build() { return build.tile_max == 64; }

std::string case_name(const std::string &suffix) {
  return std::string(small_build() ? "top_small_" : "top_default_") + suffix;
}

void bring_up() {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00020000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000002u);
  ctrl(HBD_CTRL_TS_LOAD);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  ring_setup(kRing, kRingSlots);
  ring_reader(300);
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

long case_value(const Case &c, const char *key) {
  auto p = c.set.find(key);
  return p == c.set.end() ? 0L : p->second;
}

// The case's set with k = n = 1. thr replaces every class threshold when it
// is not zero.
void write_set(const Case &c, const Ensemble &e, uint32_t thr, uint32_t record_mode) {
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
  wr(HBD_REG_TRIG_WIDTH, 4);
}

void start_case(const Case &c, const Ensemble &e, uint32_t thr = 0, uint32_t record_mode = 2) {
  load(kImageA, e.image);
  write_set(c, e, thr, record_mode);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], StreamOpts());
}

// STIMULUS
StreamOpts idle_after(int cycles) {
  StreamOpts o;
  o.after = cycles;
  return o;
}

StreamOpts traffic() {
  StreamOpts o;
  o.p_idle = 0.05;
  o.line_gap = rand_range(0, 6);
  o.after = rand_range(20, 400);
  return o;
}

// A tuser beat with tlast: a frame start that a short line discards at once.
Beat pulse() {
  Beat b;
  b.user = true;
  b.last = true;
  return b;
}

void after_stream() {
  wait_stream();
  wait(8);
}

void settle() {
  wait_stream();
  wait(build.latency + 300);
}

uint32_t irq_bit(int bit) { return (rd(HBD_REG_IRQ_STATUS) >> bit) & 1u; }

void closing_checks() {
  settle();
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  static const uint32_t regs[] = {HBD_REG_STATUS,     HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM,  HBD_REG_RING_WR,
                                  HBD_REG_RING_RD,    HBD_REG_REC_INFLIGHT, HBD_REG_MODEL_ID0,
                                  HBD_REG_MODEL_ID1};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
}

}  // namespace

// SWAP AGAINST A W1C
// IRQ_SWAP of a pixel frame's start is counted two edges after its tuser
// beat. Each probe loads the bank that is not LIVE, requests a swap and
// sends a short-line frame that takes it, with a W1C of SWAP landing at one
// edge of the window. Two more probes write CTRL.SWAP on the tuser edge
// itself and the W1C two and three edges later. The last two write a second
// CTRL.SWAP one and two edges after the beat that takes the first, which
// must stay pending for the next frame.
void test_edge_swap() {
  const Case &c = load_case(case_name("main256"));
  const uint32_t swap = HBD_BIT(HBD_IRQ_SWAP);
  bring_up();
  start_case(c, c.ens[0]);
  settle();

  int probe = 0;
  auto load_other = [&c, &probe] {
    const Ensemble &e = c.ens[(size_t)(++probe % 2)];
    load(probe % 2 ? kImageB : kImageA, e.image);
  };

  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    load_other();
    wr(HBD_REG_IRQ_STATUS, swap);
    ctrl(HBD_CTRL_SWAP);
    int tag = send_beats({pulse()}, idle_after(50));
    wr_at(HBD_REG_IRQ_STATUS, swap, tag, 0, 0, edges);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_SWAP);
    check(bit == kept(edges, kCountEdge), "IRQ_STATUS.SWAP %u after a W1C %d edges after the tuser beat that took the swap",
          bit, edges);
    uint32_t status = rd(HBD_REG_STATUS);
    check(!(status & HBD_BIT(HBD_STAT_SWAP_PEND)), "STATUS 0x%08x: swap still pending after a frame start", status);
    rd(HBD_REG_MODEL_ID0);
    rd(HBD_REG_MODEL_ID1);
  }

  // CTRL.SWAP on the tuser edge, W1C on the edges after the next beat
  for (int edges = kCountEdge; edges <= kCountEdge + 1; edges++) {
    load_other();
    wr(HBD_REG_IRQ_STATUS, swap);
    int tag = send_beats({pulse(), Beat()}, idle_after(50));
    wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), tag, 0, 0, 0);
    wr_at(HBD_REG_IRQ_STATUS, swap, tag, 0, 1, edges - 1);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_SWAP);
    check(bit == kept(edges, kCountEdge),
          "IRQ_STATUS.SWAP %u after a W1C %d edges after a tuser beat that met its CTRL.SWAP", bit, edges);
    rd(HBD_REG_STATUS);
  }

  // A second CTRL.SWAP just after the tuser beat that takes the first waits for the next frame
  for (int edges = 1; edges <= 2; edges++) {
    load_other();
    ctrl(HBD_CTRL_SWAP);
    int tag = send_beats({pulse()}, idle_after(50));
    wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), tag, 0, 0, edges);
    after_stream();
    uint32_t status = rd(HBD_REG_STATUS);
    check(status & HBD_BIT(HBD_STAT_SWAP_PEND),
          "STATUS 0x%08x: a CTRL.SWAP %d edges after the tuser beat that took the pending swap was lost", status, edges);
    load_other();
    send_beats({pulse()}, idle_after(50));
    after_stream();
    status = rd(HBD_REG_STATUS);
    check(!(status & HBD_BIT(HBD_STAT_SWAP_PEND)), "STATUS 0x%08x: the second swap was not taken", status);
  }

  send_frame(c.frames[1], traffic());
  closing_checks();
}

// TRIGGER AGAINST A W1C
// IRQ_TRIGGER is counted with CNT_TRIGGERS at edge e0 + L + 1. Every frame
// hits, and a W1C of TRIGGER lands from two edges before that edge to two
// after it.
void test_edge_trigger() {
  const Case &c = load_case(case_name("main256"));
  const uint32_t trigger = HBD_BIT(HBD_IRQ_TRIGGER);
  const int count_edge = (int)build.latency + 1;
  bring_up();
  start_case(c, c.ens[0], kAlwaysHit, 0);
  settle();

  for (int edges = count_edge - 2; edges <= count_edge + 2; edges++) {
    const FramePtr &frame = c.frames[(size_t)(edges - count_edge + 3) % c.frames.size()];
    wr(HBD_REG_IRQ_STATUS, trigger);
    uint64_t before = triggers_expected();
    int tag = send_frame(frame, idle_after(50));
    wr_at(HBD_REG_IRQ_STATUS, trigger, tag, frame->h - 1, frame->w / 4 - 1, edges);
    settle();
    check(triggers_expected() == before + 1, "frame %u not expected to trigger", frame_number(tag));
    uint32_t bit = irq_bit(HBD_IRQ_TRIGGER);
    check(bit == kept(edges, count_edge), "IRQ_STATUS.TRIGGER %u after a W1C at edge e0 + L + %d", bit,
          edges - (int)build.latency);
  }

  send_frame(c.frames[1], traffic());
  closing_checks();
}

// STRAY BEATS AND INJECTION DROPS AGAINST A CLEAR
// CNT_STRAY and CNT_INJ_DROP are counted two edges after the beat. A single
// stray beat is met by a CTRL.CNT_CLR at each edge of the window. Then the
// read master's address channel is held, so an injection stays active
// without reading a vector while short-line frames are dropped, each met by
// a clear the same way.
void test_edge_counters() {
  const Case &c = load_case(case_name("main256"));
  const uint32_t clear = HBD_BIT(HBD_CTRL_CNT_CLR);
  bring_up();
  start_case(c, c.ens[0]);
  settle();
  drain(200000);

  // stray beat
  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    int tag = send_beats({Beat()}, idle_after(50));
    wr_at(HBD_REG_CTRL, clear, tag, 0, 0, edges);
    after_stream();
    uint32_t strays = rd(HBD_REG_CNT_STRAY);
    check(strays == kept(edges, kCountEdge), "CNT_STRAY %u after a clear %d edges after a stray beat, %u expected",
          strays, edges, kept(edges, kCountEdge));
  }

  // pixel frames dropped for an injection
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 4);
  BusConfig held;
  held.ar = 0.0;
  bus(held);
  ctrl(HBD_CTRL_INJECT);
  wait(64);
  // The model has already made the injected records, so REC_BUSY differs.
  check(rd_raw(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_INJ_ACTIVE), "injection not active after its request");

  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    int tag = send_beats({pulse()}, idle_after(50));
    wr_at(HBD_REG_CTRL, clear, tag, 0, 0, edges);
    after_stream();
    uint32_t drops = rd(HBD_REG_CNT_INJ_DROP);
    check(drops == kept(edges, kCountEdge), "CNT_INJ_DROP %u after a clear %d edges after the dropped tuser beat, %u expected",
          drops, edges, kept(edges, kCountEdge));
    rd(HBD_REG_CNT_SHORT);
    rd(HBD_REG_CNT_STRAY);
  }

  // The model decides an injected frame when the injection starts, and the
  // block once the vectors arrive, so the clears above met the two at
  // different times. One more clear after the injection brings every
  // counter back in line with the model.
  bus(BusConfig());
  wait_inject(400000);
  drain(200000);
  ctrl(HBD_CTRL_CNT_CLR);
  send_frame(c.frames[1], traffic());
  closing_checks();
}

// DISCARDS AND REFUSED APPLIES AGAINST A W1C
// IRQ_DISCARD of a long line and of a missing line, and IRQ_APPLY_ERR of a
// refused apply, are set two edges after the beat. A W1C of the bit lands
// at every edge of the window. Two more probes delay the refused apply by
// a shadow write on the tuser edge.
void test_edge_irq_beats() {
  const Case &c = load_case(case_name("main256"));
  const uint32_t discard = HBD_BIT(HBD_IRQ_DISCARD);
  const uint32_t apply_err = HBD_BIT(HBD_IRQ_APPLY_ERR);
  const FramePtr &f = c.frames[1];
  bring_up();
  start_case(c, c.ens[0]);
  settle();

  // long line, on beat W/4 - 1 of line 0
  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    wr(HBD_REG_IRQ_STATUS, discard);
    StreamOpts o = idle_after(50);
    o.lines = 1;
    o.long_line = 0;
    int tag = send_frame(f, o);
    wr_at(HBD_REG_IRQ_STATUS, discard, tag, 0, f->w / 4 - 1, edges);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_DISCARD);
    check(bit == kept(edges, kCountEdge), "IRQ_STATUS.DISCARD %u after a W1C %d edges after a long-line discard",
          bit, edges);
  }
  rd(HBD_REG_CNT_LONG);

  // missing line, by a tuser beat after two lines
  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    wr(HBD_REG_IRQ_STATUS, discard);
    StreamOpts o = idle_after(0);
    o.lines = 2;
    send_frame(f, o);
    int tag = send_beats({pulse()}, idle_after(50));
    wr_at(HBD_REG_IRQ_STATUS, discard, tag, 0, 0, edges);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_DISCARD);
    check(bit == kept(edges, kCountEdge), "IRQ_STATUS.DISCARD %u after a W1C %d edges after a missing-line discard",
          bit, edges);
  }
  rd(HBD_REG_CNT_MISSING);

  // refused apply, TILES_X above 8
  wr(HBD_REG_TILES_X, 9);
  for (int edges = kFirstEdge; edges <= kLastEdge; edges++) {
    wr(HBD_REG_IRQ_STATUS, apply_err);
    ctrl(HBD_CTRL_APPLY);
    int tag = send_beats({pulse()}, idle_after(50));
    wr_at(HBD_REG_IRQ_STATUS, apply_err, tag, 0, 0, edges);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_APPLY_ERR);
    check(bit == kept(edges, kCountEdge), "IRQ_STATUS.APPLY_ERR %u after a W1C %d edges after the tuser beat",
          bit, edges);
  }

  // the same apply delayed by a shadow write on the tuser edge
  for (int edges = kCountEdge; edges <= kCountEdge + 1; edges++) {
    wr(HBD_REG_IRQ_STATUS, apply_err);
    ctrl(HBD_CTRL_APPLY);
    int tag = send_beats({pulse(), Beat()}, idle_after(50));
    wr_at(HBD_REG_TILES_X, 9, tag, 0, 0, 0);
    wr_at(HBD_REG_IRQ_STATUS, apply_err, tag, 0, 1, edges - 1);
    after_stream();
    uint32_t bit = irq_bit(HBD_IRQ_APPLY_ERR);
    check(bit == kept(edges, kCountEdge),
          "IRQ_STATUS.APPLY_ERR %u after a W1C %d edges after a tuser beat that met a shadow write", bit, edges);
  }
  rd(HBD_REG_CNT_APPLY_REF);
  wr(HBD_REG_TILES_X, (uint32_t)case_value(c, "tiles_x"));
  ctrl(HBD_CTRL_APPLY);

  send_frame(c.frames[2], traffic());
  closing_checks();
}

// EDGES AFTER RESET RELEASE
// Beats from edge r: a tuser beat at r, a tuser beat with tlast at r + 1 and
// a whole frame of the reset set from r + 2. Only the frame counts, as one
// accepted frame with no stray beat. The first APB read completes at r + 3.
// A second release takes an APB write at r + 3. A third drives eight beats
// from r with the only tuser at r + 2 and tlast on the last, which make one
// short line and no stray beat.
void test_reset_edges() {
  const Case &c = load_case(case_name("main256"));
  const Frame &f = *c.frames[0];
  check((uint32_t)f.w == HBD_RST_FRAME_W && (uint32_t)f.h == HBD_RST_FRAME_H, "case frame %dx%d is not the reset set's size", f.w,
        f.h);

  // frame from r + 2
  std::vector<Beat> beats(2);
  beats[0].user = true;
  beats[0].data = 0x0FFF0FFF0FFF0FFFull;
  beats[1].user = true;
  beats[1].last = true;
  for (int y = 0; y < f.h; y++)
    for (int b = 0; b < f.w / 4; b++) {
      Beat beat;
      for (int k = 0; k < 4; k++)
        beat.data |= (uint64_t)f.pix[(size_t)y * (size_t)f.w + 4u * (size_t)b + (size_t)k] << (16 * k);
      beat.user = y == 0 && b == 0;
      beat.last = b == f.w / 4 - 1;
      beats.push_back(beat);
    }
  reset(6, beats, true);
  uint64_t r = release_edge();
  rd(HBD_REG_ID);
  check(last_access_edge() == r + 3, "first read completed at edge r + %lld, r + 3 wanted",
        (long long)(last_access_edge() - r));
  settle();
  uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
  uint32_t stray = rd(HBD_REG_CNT_STRAY);
  uint32_t number = rd(HBD_REG_FRAME_NUM);
  check(accepted == 1 && stray == 0 && number == 1,
        "frame from edge r + 2: CNT_ACCEPTED %u, CNT_STRAY %u and FRAME_NUM %u, 1, 0 and 1 expected", accepted,
        stray, number);
  rd(HBD_REG_CNT_SHORT);
  rd(HBD_REG_CNT_DECIDED);
  rd(HBD_REG_STATUS);

  // APB write at r + 3
  const uint32_t enable = 0x5A5Au;
  reset(6, {}, true);
  r = release_edge();
  wr(HBD_REG_IRQ_ENABLE, enable);
  check(last_access_edge() == r + 3, "first write completed at edge r + %lld, r + 3 wanted",
        (long long)(last_access_edge() - r));
  uint32_t value = rd(HBD_REG_IRQ_ENABLE);
  check(value == enable, "IRQ_ENABLE 0x%08x after a write at edge r + 3, 0x%08x expected", value, enable);

  // tuser at r + 2, then a short line
  std::vector<Beat> start(8);
  start[2].user = true;
  start[7].last = true;
  reset(6, start);
  after_stream();
  uint32_t shorts = rd(HBD_REG_CNT_SHORT);
  stray = rd(HBD_REG_CNT_STRAY);
  number = rd(HBD_REG_FRAME_NUM);
  check(shorts == 1 && stray == 0 && number == 1,
        "tuser at edge r + 2: CNT_SHORT %u, CNT_STRAY %u and FRAME_NUM %u, 1, 0 and 1 expected", shorts, stray,
        number);

  // pixel frames after the releases
  bring_up();
  start_case(c, c.ens[0]);
  send_frame(c.frames[1], traffic());
  closing_checks();
  check(rd(HBD_REG_CNT_ACCEPTED) == 2, "pixel frames after the releases were not accepted");
}

// SWAP REQUEST ONE EDGE AFTER A SWAP IS TAKEN
// A pending swap is taken by a tuser beat, and CTRL.SWAP is written again at
// the next edge. That request comes after the frame start, so it must stay
// pending until the other bank is loaded and the next frame takes it.
void test_edge_swap_again() {
  const Case &c = load_case(case_name("main256"));
  bring_up();
  start_case(c, c.ens[0]);
  settle();

  load(kImageB, c.ens[1].image);
  ctrl(HBD_CTRL_SWAP);
  int tag = send_beats({pulse()}, idle_after(50));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), tag, 0, 0, 1);
  after_stream();
  uint32_t status = rd(HBD_REG_STATUS);
  check(status & HBD_BIT(HBD_STAT_SWAP_PEND),
        "STATUS 0x%08x: a swap written one edge after the tuser beat that took the last one is lost", status);

  load(kImageA, c.ens[0].image);
  send_frame(c.frames[1], traffic());
  settle();
  status = rd(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_SWAP_PEND)), "STATUS 0x%08x: the second swap was not taken", status);
  check(((status >> HBD_STAT_BANK0_LSB) & 7u) == 3u, "STATUS 0x%08x: bank 0 is not LIVE after the second swap",
        status);
  rd(HBD_REG_MODEL_ID0);
  rd(HBD_REG_MODEL_ID1);
  closing_checks();
}

// RING CONFIGURATION AGAINST THE NEXT ACCESS
// A write to RING_SIZE sets both pointers to 0 at its edge, so RING_WR read
// in the APB access right behind the write is 0. Records written since the
// ring was set up leave RING_WR above 0 ahead of the write.
void test_edge_ring_config() {
  const Case &c = load_case(case_name("main256"));
  bring_up();
  start_case(c, c.ens[0], 0, 1);
  for (int i = 0; i < 2; i++) {
    settle();
    drain(200000);
    ring_reader_stop();
    wait(1000);
    uint32_t wrp = rd(HBD_REG_RING_WR);
    check(wrp != 0, "RING_WR is 0 ahead of the write, so the probe shows nothing");
    wr_async(i ? HBD_REG_RING_BASE : HBD_REG_RING_SIZE, i ? kRing : kRingSlots);
    uint32_t after = rd(HBD_REG_RING_WR);
    check(after == 0, "RING_WR %u read right after a %s write, expected 0", after, i ? "RING_BASE" : "RING_SIZE");
    ring_setup(kRing, kRingSlots);
    ring_reader(300);
    send_frame(c.frames[(size_t)(i + 1) % c.frames.size()], traffic());
  }
  closing_checks();
}

// STATUS RIGHT BEHIND A COMMAND
// CTRL.HIST_CLR, CTRL.LOAD and an accepted CTRL.INJECT reach STATUS from the
// edge after their write edge, so a STATUS read in the APB access right
// behind the write shows the state before the command and the next read
// shows HIST_PEND, LOAD_BUSY with the target bank LOADING, and INJ_ACTIVE.
// The reads are not compared with the model, whose REC_BUSY runs ahead of
// the block during an injection, and the named bits are checked instead.
void test_edge_status_commands() {
  const Case &c = load_case(case_name("main256"));
  bring_up();
  start_case(c, c.ens[0]);
  settle();
  drain(200000);

  // history reset request, no frame in progress
  wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR));
  uint32_t status = rd_raw(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_HIST_PEND)), "STATUS 0x%08x right behind CTRL.HIST_CLR: HIST_PEND already set",
        status);
  status = rd_raw(HBD_REG_STATUS);
  check(status & HBD_BIT(HBD_STAT_HIST_PEND), "STATUS 0x%08x one access after CTRL.HIST_CLR: HIST_PEND clear", status);
  rd(HBD_REG_STATUS);

  // load into bank 1, which is not LIVE
  mem_put(kImageB, c.ens[1].image);
  wr(HBD_REG_MODEL_ADDR, kImageB);
  wr(HBD_REG_MODEL_LEN, (uint32_t)c.ens[1].image.size());
  wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD));
  status = rd_raw(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_LOAD_BUSY)), "STATUS 0x%08x right behind CTRL.LOAD: LOAD_BUSY already set", status);
  check(((status >> HBD_STAT_BANK1_LSB) & 7u) != 1u, "STATUS 0x%08x right behind CTRL.LOAD: bank 1 already LOADING",
        status);
  status = rd_raw(HBD_REG_STATUS);
  check(status & HBD_BIT(HBD_STAT_LOAD_BUSY), "STATUS 0x%08x one access after CTRL.LOAD: LOAD_BUSY clear", status);
  check(((status >> HBD_STAT_BANK1_LSB) & 7u) == 1u, "STATUS 0x%08x one access after CTRL.LOAD: bank 1 not LOADING",
        status);
  wait_load();

  // injection of one frame
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 4);
  wr_async(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT));
  status = rd_raw(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_INJ_ACTIVE)), "STATUS 0x%08x right behind CTRL.INJECT: INJ_ACTIVE already set",
        status);
  status = rd_raw(HBD_REG_STATUS);
  check(status & HBD_BIT(HBD_STAT_INJ_ACTIVE), "STATUS 0x%08x one access after CTRL.INJECT: INJ_ACTIVE clear", status);
  wait_inject(400000);

  send_frame(c.frames[1], traffic());
  closing_checks();
}

}  // namespace tb
