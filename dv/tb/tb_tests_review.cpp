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
const uint32_t kNeverHit = 0x7FFFFFFFu;
const uint32_t kAlwaysHit = 0x80000000u;

// BRING-UP AND SOFTWARE STEPS
void bring_up() {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00004000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000003u);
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

void load_regs(uint32_t addr, const std::vector<uint8_t> &image) {
  mem_put(addr, image);
  wr(HBD_REG_MODEL_ADDR, addr);
  wr(HBD_REG_MODEL_LEN, (uint32_t)image.size());
}

void load(uint32_t addr, const std::vector<uint8_t> &image) {
  load_regs(addr, image);
  ctrl(HBD_CTRL_LOAD);
  wait_load();
}

// Polls INJ_ACTIVE like software, tells the model when it fell and compares
// the status once the records of the last injected frame are written.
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
  wait_stream();
  wait(build.latency + 300);
  rd(HBD_REG_STATUS);
  rd(HBD_REG_INJ_STATUS);
  return true;
}

struct Geometry {
  long tile_log2 = -1;
  long tiles_x = -1;
  long tiles_y = -1;
  long grid_x0 = -1;
  long grid_y0 = -1;
};

long case_value(const Case &c, const char *key) {
  auto p = c.set.find(key);
  return p == c.set.end() ? 0L : p->second;
}

long pick(long value, long fallback) { return value >= 0 ? value : fallback; }

// Writes the shadowed set in record mode 2 with k = n = 1. thr overrides
// every class threshold when it is non-zero.
void write_set(const Case &c, const Ensemble *e, const Geometry &g = Geometry(), uint32_t thr = 0) {
  wr(HBD_REG_FRAME_W, (uint32_t)c.width);
  wr(HBD_REG_FRAME_H, (uint32_t)c.height);
  wr(HBD_REG_TILE_LOG2, (uint32_t)pick(g.tile_log2, case_value(c, "tile_log2")));
  wr(HBD_REG_GRID_X0, (uint32_t)pick(g.grid_x0, case_value(c, "grid_x0")));
  wr(HBD_REG_GRID_Y0, (uint32_t)pick(g.grid_y0, case_value(c, "grid_y0")));
  wr(HBD_REG_TILES_X, (uint32_t)pick(g.tiles_x, case_value(c, "tiles_x")));
  wr(HBD_REG_TILES_Y, (uint32_t)pick(g.tiles_y, case_value(c, "tiles_y")));
  wr(HBD_REG_PEDESTAL, (uint32_t)case_value(c, "pedestal"));
  wr(HBD_REG_SAT_LEVEL, (uint32_t)case_value(c, "sat_level"));
  wr(HBD_REG_BRIGHT_THR, (uint32_t)case_value(c, "bright_thr"));
  for (uint32_t i = 0; i < 4; i++) {
    uint32_t value = thr ? thr : e ? (uint32_t)e->thr[i] : HBD_RST_CLASS_THR;
    wr(HBD_REG_CLASS_THR0 + 4u * i, value);
  }
  wr(HBD_REG_PERSIST, 1u << HBD_PERSIST_K_LSB | 1u << HBD_PERSIST_N_LSB);
  wr(HBD_REG_RECORD_MODE, 2);
  wr(HBD_REG_TRIG_WIDTH, 4);
}

void start_case(const Case &c, const Ensemble &e, uint32_t image, const Geometry &g = Geometry(),
                uint32_t thr = 0) {
  load(image, e.image);
  write_set(c, &e, g, thr);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
}

void set_injection(const Case &c, int frames, int tiles) {
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, (uint32_t)frames);
  wr(HBD_REG_INJ_TILES, (uint32_t)tiles);
}

// Reads a register that the model must predict in every bit at this point.
void rd_exact(uint32_t addr) {
  uint32_t value = 0, mask = 0;
  rd(addr);
  hbd_ref_reg_expect(model(), addr, &value, &mask);
  check(mask == 0xFFFFFFFFu, "register 0x%03x predicted only under mask 0x%08x", addr, mask);
}

// CLOSING CHECKS
void final_registers() {
  static const uint32_t regs[] = {HBD_REG_STATUS,      HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS,  HBD_REG_FRAME_NUM,  HBD_REG_MODEL_ID0,
                                  HBD_REG_MODEL_ID1,   HBD_REG_RING_WR,    HBD_REG_REC_INFLIGHT};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
}

void finish() {
  wait_stream();
  wait(build.latency + 300);
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  final_registers();
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles",
        (unsigned long long)tready_low_cycles());
  info("records checked %llu, triggers %llu", (unsigned long long)records_checked(),
       (unsigned long long)triggers_seen());
}

StreamOpts traffic() {
  StreamOpts o;
  o.p_idle = 0.05;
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

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }

}  // namespace

// INJECTION AFTER AN EARLY DISCARD
// Injection requested on line 3 of a pixel frame that is then discarded
// before any tile completed, so the frame leaves no token behind. The
// injection must still run, and pixel frames must be accepted after it. The
// same with a missing line, and with a discard after the first band has been
// scored.
void test_review_inject_discard() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const int tile = 1 << case_value(c, "tile_log2");
  bring_up();
  start_case(c, c.ens[0], kImageA);
  set_injection(c, 2, 4);
  send_frame(frame(0), traffic());
  settle();

  StreamOpts cut = back_to_back(1);
  cut.short_line = 4;
  cut.short_beat = 5;
  cut.lines = 5;
  int f1 = send_frame(frame(1), cut);
  send_frame(frame(2), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), f1, 3, 0, 0);
  wait_inject(400000);
  rd(HBD_REG_CNT_INJ_DROP);
  send_frame(frame(3), traffic());
  settle();

  StreamOpts part = back_to_back(1);
  part.lines = 4;
  int f4 = send_frame(frame(4), part);
  send_frame(frame(5), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), f4, 3, 0, 0);
  wait_inject(400000);
  rd(HBD_REG_CNT_MISSING);
  send_frame(frame(6), traffic());
  settle();

  cut.short_line = tile + 3;
  cut.lines = tile + 4;
  int f7 = send_frame(frame(7), cut);
  send_frame(frame(0), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), f7, tile + 2, 0, 0);
  wait_inject(400000);
  send_frame(frame(1), traffic());
  send_frame(frame(2), traffic());
  finish();
  uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
  uint32_t dropped = rd(HBD_REG_CNT_INJ_DROP);
  check(accepted == 5 && dropped == 3, "%u pixel frames accepted and %u dropped, 5 and 3 expected",
        accepted, dropped);
}

// NO LIVE MODEL AT POWER-UP
// Pixels stream from the first cycles after reset, with both banks empty and
// the lane memories holding their random power-up contents. Two loads into
// bank 0 run while bands complete, the second under a slow read channel.
// The frames before the swap are invalid, and no ECC event of theirs may mark
// the bank corrupt, so every frame after the swap is valid.
void test_review_no_model() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const int tile = 1 << case_value(c, "tile_log2");
  std::vector<int> tags;
  for (int j = 0; j < 6; j++) tags.push_back(send_frame(frame(j), back_to_back(1)));
  for (int j = 6; j < 9; j++) tags.push_back(send_frame(frame(j), traffic()));
  bring_up();
  write_set(c, &c.ens[0]);
  ctrl(HBD_CTRL_APPLY);

  load_regs(kImageA, c.ens[0].image);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD), tags[1], tile - 2, 0, 0);
  wait_load();
  rd(HBD_REG_CNT_ECC_CORR);
  rd(HBD_REG_CNT_ECC_UNCORR);

  BusConfig slow;
  slow.r = 0.25;
  bus(slow);
  load_regs(kImageB, c.ens[1].image);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_LOAD), tags[3], 2 * tile - 2, 0, 0);
  wait_load();
  bus(BusConfig());
  rd(HBD_REG_CNT_ECC_UNCORR);
  write_set(c, &c.ens[1]);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_APPLY));
  size_t next = 0;
  while (next < tags.size() && frame_number(tags[next]) != 0) next++;
  check(next + 2 <= tags.size(), "the second load ended too late to leave two frames after the swap");
  if (next == tags.size()) next--;
  wait_started(tags[next]);
  uint32_t first_live = frame_number(tags[next]);
  uint64_t live_frames = tags.size() - next;

  uint64_t valid_frames = 0;
  on_record([&valid_frames, first_live](const Record &r) {
    if (!r.okay || rec_type(r) != 2 || r.w[1] < first_live) return;
    check(!(rec_flags(r) & 0x82), "frame %u after the swap: flags 0x%02x, valid decision expected",
          r.w[1], rec_flags(r));
    valid_frames++;
  });
  finish();
  check(valid_frames == live_frames, "%llu valid frame records after the swap, %llu expected",
        (unsigned long long)valid_frames, (unsigned long long)live_frames);
}

// HISTORY RESETS ON CONSECUTIVE FRAMES
// Geometry applies taken by two frames in a row with one idle cycle between
// them, then a HIST_CLR in the middle of a flagged frame and another on a
// flagged frame's last beat. The records' HIST_RESET flags and temporal
// features are compared with the model throughout.
void test_review_hist_pending() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  Geometry g1, g2;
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
  start_case(c, e, kImageA);
  send_frame(frame(0), traffic());
  settle();

  // two applies in a row
  write_set(c, &e, g1);
  int f1 = send_frame(frame(1), back_to_back(1));
  int f2 = send_frame(frame(2), back_to_back(1));
  int f3 = send_frame(frame(3), back_to_back(1));
  send_frame(frame(4), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY), f1, 0, 0, 0);
  write_set(c, &e, g2);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY), f2, 0, 0, 0);
  wait_started(f3);
  rd(HBD_REG_STATUS);
  settle();

  // HIST_CLR ahead of a frame and again in its middle
  int f5 = send_frame(frame(5), back_to_back(1));
  send_frame(frame(6), back_to_back(1));
  send_frame(frame(7), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR), f5, 0, 0, 0);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR), f5, c.height / 2, 3, 0);
  settle();

  // HIST_CLR on a flagged frame's last beat, and geometry applied in the
  // middle of a flagged frame
  ctrl(HBD_CTRL_HIST_CLR);
  int f8 = send_frame(frame(0), back_to_back(1));
  int f9 = send_frame(frame(1), back_to_back(1));
  send_frame(frame(2), back_to_back(1));
  send_frame(frame(3), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR), f8, c.height - 1, c.width / 4 - 1, 0);
  write_set(c, &e, g1);
  wait_started(f9);
  wait(2000);
  ctrl(HBD_CTRL_APPLY);
  finish();

  uint32_t status = rd(HBD_REG_STATUS);
  check(!(status & HBD_BIT(HBD_STAT_HIST_PEND)), "STATUS 0x%08x: history reset still pending", status);
}

// INJECTED DECISION WHILE A PIXEL DECISION WAITS FOR L
// One tile in the frame's last band, so the pixel frame's decision comes
// late. Injection of one frame of one tile is requested on the last line,
// and an apply taken by the injected frame gives it the opposite result. The
// pin must follow the pixel frame at exactly L, once for a triggering pixel
// frame with an injected miss and once the other way round.
void test_review_inject_decision() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const long tile = 1L << case_value(c, "tile_log2");
  Geometry one;
  one.tiles_x = 1;
  one.tiles_y = 1;
  one.grid_x0 = c.width - tile;
  one.grid_y0 = c.height - tile;
  bring_up();
  start_case(c, e, kImageA, one, kAlwaysHit);
  set_injection(c, 1, 1);
  send_frame(frame(0), traffic());
  settle();

  // The injected frame must be decided before the pixel frame's trigger
  // time, or the test shows nothing. Its frame record's response bounds that.
  uint64_t injected_written = 0;
  on_record([&injected_written](const Record &r) {
    if (r.okay && rec_type(r) == 2 && (rec_flags(r) & 1) && !injected_written) injected_written = r.edge;
  });

  uint64_t before = triggers_expected();
  int p1 = send_frame(frame(1), back_to_back(1));
  write_set(c, &e, one, kNeverHit);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_INJECT), p1, c.height - 1, 0, 0);
  wait_inject(400000);
  uint64_t due = last_beat_edge(p1) + build.latency;
  check(injected_written && injected_written < due,
        "injected frame record written at edge %llu, not before the pixel trigger edge %llu",
        (unsigned long long)injected_written, (unsigned long long)due);
  check(triggers_expected() == before + 1, "the triggering pixel frame was not expected to trigger");

  int p2 = send_frame(frame(2), back_to_back(1));
  write_set(c, &e, one, kAlwaysHit);
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_INJECT), p2, c.height - 1, 0, 0);
  wait_inject(400000);
  check(triggers_expected() == before + 1, "a missing pixel frame was expected to trigger");

  // a pixel frame after the injection triggers again
  send_frame(frame(3), traffic());
  finish();
  rd(HBD_REG_CNT_TRIG_LATE);
  check(triggers_seen() == before + 2, "trigger_o rose %llu times, %llu expected",
        (unsigned long long)triggers_seen(), (unsigned long long)(before + 2));
}

// SCRUBBER FINDS A FAULT IN A READY BANK
// A single-bit fault in a READY bank is corrected by the scrubber before the
// bank is swapped in. A double-bit fault in the next READY bank must take it
// out of service, so a swap request then leaves the good LIVE bank in place
// until a clean load follows.
void test_review_ready_corrupt() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const uint64_t words = (uint64_t)build.trees * ((2ull << build.depth) - 1);
  const uint32_t interval = 4;
  const uint64_t sweep = 4 * words * interval + 2000;  // two passes over both banks
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(frame(0), traffic());
  settle();

  // single-bit fault in bank 1
  wr(HBD_REG_ECC_INJ_WORD, 7);
  wr(HBD_REG_ECC_INJ, 12u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
  load(kImageB, c.ens[1].image);
  wr(HBD_REG_SCRUB_INT, interval);
  wait(sweep);
  wait_scrub_settled();
  rd_exact(HBD_REG_STATUS);
  rd_exact(HBD_REG_IRQ_STATUS);
  rd_exact(HBD_REG_CNT_ECC_CORR);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(1), traffic());
  settle();

  // double-bit fault in bank 0, now empty
  wr(HBD_REG_SCRUB_INT, 0);
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, 3u << HBD_ECC_INJ_A_LSB | 20u << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_ARM) |
                          HBD_BIT(HBD_ECC_INJ_DOUBLE));
  load(kImageA, c.ens[0].image);
  wr(HBD_REG_SCRUB_INT, interval);
  wait(sweep);
  wait_scrub_settled();
  rd_exact(HBD_REG_STATUS);
  rd(HBD_REG_LOAD_STATUS);
  rd_exact(HBD_REG_IRQ_STATUS);
  rd_exact(HBD_REG_CNT_ECC_UNCORR);
  rd_exact(HBD_REG_MODEL_ID0);
  rd(HBD_REG_CNT_LOADS_ERR);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(2), traffic());
  send_frame(frame(3), traffic());
  settle();
  rd(HBD_REG_STATUS);

  // a clean load into bank 0, taken by the pending swap
  wr(HBD_REG_SCRUB_INT, 0);
  load(kImageA, c.ens[0].image);
  send_frame(frame(4), traffic());
  finish();
}

// MODEL STORE RULES
// MODEL_IDn of loading and emptied banks, a last image beat with a bit set
// above the CRC, and the two test faults the ECC_INJ fields allow beyond one
// flip per bit: BIT_B equal to BIT_A, and a bit index above 38.
void test_review_store_rules() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(frame(0), traffic());
  settle();

  load_regs(kImageB, c.ens[1].image);
  ctrl(HBD_CTRL_LOAD);
  wait(200);
  rd(HBD_REG_MODEL_ID1);
  wait_load();
  rd(HBD_REG_MODEL_ID1);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(1), traffic());
  settle();
  rd(HBD_REG_MODEL_ID0);
  rd(HBD_REG_MODEL_ID1);

  // a bit above the CRC in the last beat
  std::vector<uint8_t> upper = c.ens[0].image;
  upper[upper.size() - 7] = 0x10;
  load(kImageA, upper);
  rd(HBD_REG_MODEL_ID0);
  rd(HBD_REG_CNT_LOADS_ERR);

  // BIT_B equal to BIT_A in the root word of tree 0
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, 5u << HBD_ECC_INJ_A_LSB | 5u << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_ARM) |
                          HBD_BIT(HBD_ECC_INJ_DOUBLE));
  load(kImageA, c.ens[0].image);
  rd(HBD_REG_ECC_INJ);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(2), traffic());
  settle();
  rd(HBD_REG_CNT_ECC_CORR);
  rd(HBD_REG_CNT_ECC_UNCORR);

  // bit 45 of a 39-bit code word
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, 45u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
  load(kImageB, c.ens[1].image);
  rd(HBD_REG_ECC_INJ);
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(3), traffic());
  finish();
  rd(HBD_REG_MODEL_ID0);
  rd(HBD_REG_MODEL_ID1);
}

// INJECTION READ ERRORS
// Three frames of four vectors, with an error on the last beat of a vector
// in the middle frame, on the first beat of the first vector, on the last
// beat of the last vector, and on two beats of one injection. A clean
// injection then clears the error, and a second request while one runs is
// refused and changes nothing. Pixel frames follow each injection.
void test_review_inject_error() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  const uint32_t vector = 128;
  const uint32_t beat = 16;
  bring_up();
  start_case(c, c.ens[0], kImageA);
  set_injection(c, 3, 4);
  send_frame(frame(0), traffic());
  settle();

  auto inject_with_errors = [&](std::vector<uint32_t> bad, int pixel) {
    for (uint32_t a : bad) mem_error(kInject + a, beat, true);
    ctrl(HBD_CTRL_INJECT);
    wait_inject(400000);
    for (uint32_t a : bad) mem_error(kInject + a, beat, false);
    uint32_t status = rd(HBD_REG_INJ_STATUS);
    check(status >> HBD_INJ_ERR_BIT & 1, "INJ_STATUS 0x%08x after a read error, ERR expected", status);
    rd(HBD_REG_IRQ_STATUS);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_INJ_ERR) | HBD_BIT(HBD_IRQ_INJ_DONE));
    send_frame(frame(pixel), traffic());
    settle();
  };

  inject_with_errors({6 * vector + 7 * beat}, 1);
  inject_with_errors({0}, 2);
  inject_with_errors({11 * vector + 7 * beat}, 3);
  inject_with_errors({5 * vector, 9 * vector}, 4);

  // a clean injection clears the error, and a second request while one runs
  // is refused
  ctrl(HBD_CTRL_INJECT);
  wait_inject(400000);
  send_frame(frame(5), traffic());
  settle();
  ctrl(HBD_CTRL_INJECT);
  ctrl(HBD_CTRL_INJECT);
  wait_inject(400000);
  rd(HBD_REG_IRQ_STATUS);
  send_frame(frame(6), traffic());
  finish();
  check(rd(HBD_REG_CNT_INJECTED) == 1 + 0 + 2 + 1 + 3 + 3, "injected frames decided");
}

// SCRUB RATE
// A single-bit fault in the READY bank, with no traffic and no load, must be
// found within one pass over both banks at one word every SCRUB_INT cycles.
// Measured at intervals 1 and 8, each on a fresh fault. Every poll is
// compared with the model. It knows the walk's place before the first read,
// so the first find must fall in a window of one interval plus 64 cycles.
void test_review_scrub_rate() {
  const Case &c = load_case(case_name("main256"));
  const uint64_t words = (uint64_t)build.trees * ((2ull << build.depth) - 1);
  const uint64_t slack = 200;
  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  settle();

  for (uint32_t interval : {1u, 8u}) {
    wr(HBD_REG_SCRUB_INT, 0);
    rd(HBD_REG_CNT_ECC_CORR);
    uint32_t base = rd_raw(HBD_REG_CNT_ECC_CORR);
    wr(HBD_REG_ECC_INJ_WORD, (uint32_t)(words / 3));
    wr(HBD_REG_ECC_INJ, 30u << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM));
    load(kImageB, c.ens[1].image);
    wr(HBD_REG_SCRUB_INT, interval);
    uint64_t start = last_access_edge();
    uint64_t bound = 2 * words * interval + slack;
    uint64_t found = 0;
    while (!found && now() - start < 4 * bound) {
      if (rd(HBD_REG_CNT_ECC_CORR) != base) found = last_access_edge();
      wait(16);
    }
    info("FIGURE scrubber at interval %u found the fault %llu cycles after it was enabled, bound %llu",
         interval, (unsigned long long)(found ? found - start : 0), (unsigned long long)bound);
    check(found && found - start <= bound,
          "scrubber at interval %u: fault found after %llu cycles, one pass of both banks is %llu",
          interval, (unsigned long long)(found ? found - start : 0), (unsigned long long)bound);
    // Compared against the model's range at once, then exactly once its
    // latest find has passed.
    rd(HBD_REG_CNT_ECC_CORR);
    wait_scrub_settled();
    rd_exact(HBD_REG_CNT_ECC_CORR);
    rd_exact(HBD_REG_IRQ_STATUS);
    rd_exact(HBD_REG_STATUS);
  }
  wr(HBD_REG_SCRUB_INT, 0);
  finish();
}

// REFUSED INJECTION ON A FRAME START
// CTRL.INJECT written at the edge of a pixel frame's tuser beat with
// INJ_TILES 0, then INJ_FRAMES 0, then INJ_TILES 65. Each request must be
// refused with IRQ_INJ_ERR alone, so its frame is scored and counted as
// usual. An accepted request at the same edge then drops its frame.
void test_inject_refused() {
  const Case &c = load_case(case_name("main256"));
  int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[i % scenes]; };
  bring_up();
  start_case(c, c.ens[0], kImageA);
  set_injection(c, 1, 4);
  send_frame(frame(0), traffic());
  settle();

  std::vector<uint32_t> decided;  // pixel frames with a frame record
  on_record([&decided](const Record &r) {
    if (r.okay && rec_type(r) == 2 && !(rec_flags(r) & 1)) decided.push_back(r.w[1]);
  });
  auto was_decided = [&decided](uint32_t number) {
    for (uint32_t d : decided)
      if (d == number) return true;
    return false;
  };

  struct Refusal {
    uint32_t frames, tiles;
  };
  const Refusal refusals[] = {{2, 0}, {0, 4}, {2, 65}};
  std::vector<int> refused_tags;
  for (const Refusal &q : refusals) {
    wr(HBD_REG_INJ_FRAMES, q.frames);
    wr(HBD_REG_INJ_TILES, q.tiles);
    int tag = send_frame(frame((int)refused_tags.size() + 1), back_to_back(1));
    wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), tag, 0, 0, 0);
    refused_tags.push_back(tag);
    settle();
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    check(irq & HBD_BIT(HBD_IRQ_INJ_ERR),
          "INJ_FRAMES %u, INJ_TILES %u: IRQ_STATUS 0x%08x without INJ_ERR", q.frames, q.tiles, irq);
    rd(HBD_REG_STATUS);
    rd(HBD_REG_INJ_STATUS);
    rd(HBD_REG_FRAME_NUM);
    rd(HBD_REG_CNT_INJ_DROP);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_INJ_ERR));
  }

  // an accepted request at the same edge
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, 4);
  int dropped = send_frame(frame(4), back_to_back(1));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_INJECT), dropped, 0, 0, 0);
  wait_inject(400000);
  send_frame(frame(5), traffic());
  finish();

  for (int tag : refused_tags)
    check(frame_number(tag) != 0 && was_decided(frame_number(tag)),
          "frame %u met a refused request and has no frame record", frame_number(tag));
  check(!was_decided(frame_number(dropped)), "frame %u met an accepted request and was decided",
        frame_number(dropped));
  uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED);
  uint32_t drops = rd(HBD_REG_CNT_INJ_DROP);
  check(accepted == 5 && drops == 1, "%u pixel frames accepted and %u dropped, 5 and 1 expected",
        accepted, drops);
}

// BEATS AS RESET RELEASES
// Beats driven back to back from the first edge after rst_n rises, the
// first two with tuser and the second also with tlast. The two edges the
// reset synchronizer still holds are ignored, so neither starts a frame or
// ends a short line, and only the later beats count as stray. Pixel frames
// are then scored as usual.
void test_reset_release() {
  const Case &c = load_case(case_name("main256"));
  const size_t held = 2;
  std::vector<Beat> early(10);
  for (size_t i = 0; i < early.size(); i++) early[i].data = 0x0001000100010001ull * (i + 1);
  early[0].user = true;
  early[1].user = true;
  early[1].last = true;
  reset(6, early);
  wait_stream();
  wait(8);
  uint32_t stray = rd(HBD_REG_CNT_STRAY);
  uint32_t number = rd(HBD_REG_FRAME_NUM);
  check(stray == early.size() - held && number == 0,
        "CNT_STRAY %u and FRAME_NUM %u after the release, %zu and 0 expected", stray, number,
        early.size() - held);

  bring_up();
  start_case(c, c.ens[0], kImageA);
  send_frame(c.frames[0], traffic());
  send_frame(c.frames[1], traffic());
  finish();
  rd(HBD_REG_CNT_STRAY);
  check(rd(HBD_REG_CNT_ACCEPTED) == 2, "pixel frames after the release were not accepted");
}

}  // namespace tb
