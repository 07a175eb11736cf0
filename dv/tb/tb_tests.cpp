#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "tb_env.h"

using namespace tb;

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
  wr(HBD_REG_TS_LOAD_LO, 0x00001000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000002u);
  ctrl(HBD_CTRL_TS_LOAD);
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
  wr(HBD_REG_BRIGHT_THR, (uint32_t)set("bright_thr"));
  for (int i = 0; i < 4; i++)
    wr(HBD_REG_CLASS_THR0 + 4u * (uint32_t)i, e ? (uint32_t)e->thr[i] : HBD_RST_CLASS_THR);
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

// SMOKE
// One model, one frame, every register the model predicts.
void test_smoke() {
  const Case &c = load_case("top_" + std::string(build.tile_max == 64 ? "small" : "default") + "_main256");
  bring_up();
  load(kImageA, c.ens[0].image);
  write_set(c, &c.ens[0]);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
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
    const Ensemble &first = c.ens[0];
    load(images[slot], first.image);
    slot ^= 1;
    write_set(c, &first);
    wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));

    size_t n = c.frames.size();
    size_t swap_at = c.ens.size() > 1 ? n / 2 : n;
    for (size_t j = 0; j < n; j++) {
      if (j == swap_at) {
        // second model: loaded while the first half streams, swapped in with its thresholds
        const Ensemble &second = c.ens[1];
        start_load(images[slot], second.image);
        wait_load();
        slot ^= 1;
        write_set(c, &second);
        wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP));
      }
      int tiles = 0;
      std::vector<double> dbl = chain.frame(c, *c.frames[j], j == 0, &tiles);
      int tag = send_frame(c.frames[j], traffic());
      measure_frame(tag, dbl, tiles);
    }
    wait_stream();
    wait(build.latency + 200);
  }
  finish();
  report_figures(enforce);
}

std::vector<std::string> build_cases(const std::vector<std::string> &suffixes) {
  std::string prefix = build.tile_max == 64 ? "top_small_" : "top_default_";
  std::vector<std::string> out;
  for (const auto &s : suffixes) out.push_back(prefix + s);
  return out;
}

void test_main() {
  if (build.tile_max == 64)
    main_path(build_cases({"main256", "main512"}), true);
  else
    main_path(build_cases({"main256", "t128", "t256"}), true);
}

struct Registrar {
  Registrar() {
    register_test("smoke", 2000000, test_smoke);
    register_test("main", 60000000, test_main);
  }
} registrar;

}  // namespace
