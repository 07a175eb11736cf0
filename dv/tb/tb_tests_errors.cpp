#include <cstdint>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

using namespace tb;

namespace tb_records {
void hold_write(int channels);
}

namespace tb_errors {

namespace {

// MEMORY MAP
const uint32_t kImageA = 0x00100000u;
const uint32_t kImageB = 0x00180000u;
const uint32_t kInject = 0x00400000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;
const uint32_t kNearBoundary = 0xFC0u;  // four beats below a 4 KB boundary
const uint32_t kAlwaysHit = 0x80000000u;
const int kHoldB = 4;

// RESPONSES
const int kOkay = 0;
const int kExokay = 1;
const int kSlverr = 2;
const int kDecerr = 3;

const char *resp_name(int resp) {
  static const char *names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

// SOFTWARE STEPS
bool small_build() { return build.tile_max == 64; }

std::string case_name(const std::string &suffix) {
  return std::string(small_build() ? "top_small_" : "top_default_") + suffix;
}

void bring_up(uint32_t ring_slots = kRingSlots) {
  rd(HBD_REG_ID);
  wr(HBD_REG_TS_LOAD_LO, 0x00030000u);
  wr(HBD_REG_TS_LOAD_HI, 0x00000004u);
  ctrl(HBD_CTRL_TS_LOAD);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  if (ring_slots) {
    ring_setup(kRing, ring_slots);
    ring_reader(300);
  }
}

bool busy(uint32_t bit) { return (rd_raw(HBD_REG_STATUS) & HBD_BIT(bit)) != 0; }

void wait_load() {
  uint64_t start = now();
  wait(16);
  while (busy(HBD_STAT_LOAD_BUSY)) {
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

void wait_inject() {
  uint64_t start = now();
  wait(16);
  while (busy(HBD_STAT_INJ_ACTIVE)) {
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

long case_value(const Case &c, const char *key) {
  auto p = c.set.find(key);
  return p == c.set.end() ? 0L : p->second;
}

// The case's set with k = n = 1. thr replaces every class threshold when it
// is not zero.
void write_set(const Case &c, const Ensemble &e, uint32_t thr = 0, uint32_t record_mode = 2) {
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

int scene_frames(const Case &c) {
  int n = 0;
  for (const auto &k : c.frame_kind) n += k == "scene";
  return n;
}

void wait_started(int tag) {
  wait_for([tag] { return frame_number(tag) != 0; }, 20000000, "a frame to start");
}

// Beats of a frame's first lines (every line for -1), with tuser on the
// first beat and tlast at each line end
std::vector<Beat> frame_beats(const Frame &f, int lines) {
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

int rec_type(const Record &r) { return (int)(r.w[0] & 0xFF); }
int rec_tile(const Record &r) { return (int)((r.w[0] >> 16) & 0x3F); }
uint32_t rec_flags(const Record &r) { return (r.w[0] >> 8) & 0xFF; }

int bank_state(uint32_t status, int bank) { return (int)(status >> (HBD_STAT_BANK0_LSB + 4 * bank) & 7); }

void closing_checks() {
  settle();
  drain(400000);
  wait(600);
  ring_reader_stop();
  wait(400);
  static const uint32_t regs[] = {HBD_REG_STATUS,     HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS,
                                  HBD_REG_INJ_STATUS, HBD_REG_FRAME_NUM,  HBD_REG_MODEL_ID0,
                                  HBD_REG_MODEL_ID1,  HBD_REG_RING_WR,    HBD_REG_RING_RD,
                                  HBD_REG_REC_INFLIGHT, HBD_REG_ECC_INJ};
  for (uint32_t a : regs) rd(a);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  for (uint32_t a = HBD_REG_FRAME_W; a <= HBD_REG_TRIG_WIDTH; a += 4) rd(HBD_LIVE(a));
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
  check(tready_low_cycles() == 0, "tready was low in %llu cycles", (unsigned long long)tready_low_cycles());
}

// MODEL IMAGES
void put_word(std::vector<uint8_t> &b, size_t at, uint32_t w) {
  for (int i = 0; i < 4; i++) b[at + (size_t)i] = (uint8_t)(w >> (8 * i));
}

void seal(std::vector<uint8_t> &image) {
  put_word(image, image.size() - 16, hbd_ref_crc32(image.data(), image.size() - 16));
}

size_t body_words() { return (size_t)build.trees * (((size_t)2 << build.depth) - 1); }

uint32_t ecc_fault(int bit_a, int bit_b) {
  uint32_t v = (uint32_t)bit_a << HBD_ECC_INJ_A_LSB | HBD_BIT(HBD_ECC_INJ_ARM);
  if (bit_b >= 0) v |= (uint32_t)bit_b << HBD_ECC_INJ_B_LSB | HBD_BIT(HBD_ECC_INJ_DOUBLE);
  return v;
}

// READ BURSTS
// Bursts logged since the last clear that lie inside [base, base + bytes).
std::vector<ReadBurst> bursts_in(uint32_t base, uint32_t bytes) {
  std::vector<ReadBurst> out;
  for (const auto &b : read_bursts())
    if (b.addr >= base && b.addr < base + bytes) out.push_back(b);
  return out;
}

// A beat address at a named place of the bursts a clean read made: the
// first or last beat of the first, a middle or the last burst, or a beat in
// the middle of a middle burst.
struct Place {
  const char *what;
  uint32_t addr;
  int beat;  // its place in the burst
};

std::vector<Place> burst_places(const std::vector<ReadBurst> &bursts) {
  std::vector<Place> out;
  if (bursts.empty()) {
    check(false, "no read burst logged for the clean read");
    return out;
  }
  const ReadBurst &first = bursts.front();
  const ReadBurst &mid = bursts[bursts.size() / 2];
  const ReadBurst &last = bursts.back();
  out.push_back({"first beat of the first burst", first.addr, 0});
  out.push_back({"last beat of the first burst", first.addr + 16u * (uint32_t)(first.beats - 1), first.beats - 1});
  out.push_back({"first beat of a middle burst", mid.addr, 0});
  out.push_back({"middle beat of a middle burst", mid.addr + 16u * (uint32_t)(mid.beats / 2), mid.beats / 2});
  out.push_back({"last beat of a middle burst", mid.addr + 16u * (uint32_t)(mid.beats - 1), mid.beats - 1});
  out.push_back({"first beat of the last burst", last.addr, 0});
  out.push_back({"last beat of the last burst", last.addr + 16u * (uint32_t)(last.beats - 1), last.beats - 1});
  return out;
}

// The error was answered once at the planned address and place.
void check_served(const char *what, const Place &p, int resp) {
  const auto &served = error_beats_served();
  bool found = false;
  for (const auto &e : served)
    if (e.addr == p.addr) {
      check(!found && e.beat == p.beat && e.resp == resp,
            "%s: %s answered as beat %d of a %d-beat burst, beat %d planned", what, resp_name(e.resp), e.beat,
            e.beats, p.beat);
      found = true;
    }
  check(found, "%s: the error beat at 0x%08x was never read", what, p.addr);
}

// Independent expectation of the tile records of injected frames
struct InjectSeen {
  uint32_t first_frame = 0;
  std::map<uint32_t, std::set<int>> tiles;  // frame number, tiles with a record
  std::set<uint32_t> frames;                // frame numbers with a frame record
};

}  // namespace

// LOADER READ ERRORS
// A model image is loaded from a 4 KB aligned address and from one four
// beats below a 4 KB boundary. A clean load at each gives the bursts the
// read master issues. Every later load of the same image places one error
// beat at the first, a middle or the last beat of the first, a middle or
// the last burst, each place once with SLVERR and once with DECERR, and
// some with EXOKAY. Each must fail with cause 6, leave the target bank
// EMPTY with LOAD_ERR alone raised and the LIVE bank scoring, and a clean
// load must still succeed afterwards.
void test_errors_load_read() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &live = c.ens[0];
  const std::vector<uint8_t> &good = c.ens[1].image;
  const uint32_t size = (uint32_t)good.size();
  const int scenes = scene_frames(c);
  bring_up();
  start_case(c, live);
  send_frame(c.frames[0], traffic());
  settle();

  int n = 1;
  uint32_t errors = rd(HBD_REG_CNT_LOADS_ERR);
  uint32_t oks = rd(HBD_REG_CNT_LOADS_OK);
  for (uint32_t base : {kImageB, kImageB + kNearBoundary}) {
    read_log_clear();
    load(base, good);
    oks++;
    check(rd(HBD_REG_CNT_LOADS_OK) == oks && (rd(HBD_REG_LOAD_STATUS) & 0xF) == 0,
          "clean load from 0x%08x did not succeed", base);
    const std::vector<ReadBurst> bursts = bursts_in(base, size);
    uint32_t beats = 0;
    for (const auto &b : bursts) beats += (uint32_t)b.beats;
    info("load from 0x%08x: %zu read bursts, %u beats", base, bursts.size(), beats);
    check(beats * 16u >= size, "load from 0x%08x read %u beats of a %u-byte image", base, beats, size);

    int trial = 0;
    for (const Place &p : burst_places(bursts))
      for (int resp : {kSlverr, kDecerr, kExokay}) {
        if (resp == kExokay && trial % 3) continue;
        trial++;
        char what[160];
        std::snprintf(what, sizeof(what), "load from 0x%08x, %s on the %s (image beat %u)", base, resp_name(resp),
                      p.what, (p.addr - base) / 16u);
        mem_error_resp(p.addr, 16, resp);
        wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_LOAD_ERR) | HBD_BIT(HBD_IRQ_LOAD_DONE));
        read_log_clear();
        load(base, good);
        mem_error_resp(p.addr, 16, kOkay);
        errors++;
        check_served(what, p, resp);

        uint32_t status = rd(HBD_REG_LOAD_STATUS);
        uint32_t irq = rd(HBD_REG_IRQ_STATUS);
        uint32_t banks = rd(HBD_REG_STATUS);
        check((status & 0xF) == 6 && (status >> HBD_LOAD_BANK_BIT & 1) == 1,
              "%s: LOAD_STATUS 0x%03x, cause 6 in bank 1 expected", what, status);
        check(rd(HBD_REG_CNT_LOADS_ERR) == errors && rd(HBD_REG_CNT_LOADS_OK) == oks,
              "%s: CNT_LOADS_ERR or CNT_LOADS_OK off", what);
        check((irq & HBD_BIT(HBD_IRQ_LOAD_ERR)) && !(irq & HBD_BIT(HBD_IRQ_LOAD_DONE)),
              "%s: IRQ_STATUS 0x%04x, LOAD_ERR alone expected", what, irq);
        check(bank_state(banks, 0) == 3 && bank_state(banks, 1) == 0 && rd(HBD_REG_MODEL_ID1) == 0,
              "%s: STATUS 0x%08x, bank 0 LIVE and bank 1 EMPTY expected", what, banks);
        if (trial % 4 == 0) {
          send_frame(c.frames[(size_t)(n++ % scenes)], back_to_back(200));
          settle();
        }
      }

    // the master keeps serving loads after the errors
    load(base, good);
    oks++;
    check((rd(HBD_REG_LOAD_STATUS) & 0xF) == 0 && rd(HBD_REG_MODEL_ID1) == c.ens[1].model_id,
          "clean load from 0x%08x after the read errors failed", base);
  }

  ctrl(HBD_CTRL_SWAP);
  send_frame(c.frames[(size_t)(n % scenes)], traffic());
  closing_checks();
  check(rd(HBD_REG_MODEL_ID1) == c.ens[1].model_id, "bank 1 not LIVE with model %u after the read errors",
        c.ens[1].model_id);
}

// INJECTOR READ ERRORS
// Three frames of four vectors from an address four beats below a 4 KB
// boundary. A clean injection gives its read bursts, and each later one
// places an error beat at a named place of them, each place once with
// SLVERR and once with DECERR, and some with EXOKAY. The outcome is checked
// from the rules, beside the model: frames before the failing one are
// decided, the vectors of the failing frame read completely before the
// beat get tile records and the rest none, the frame gets no frame record,
// INJ_STATUS holds ERR and the decided count, INJ_ERR and INJ_DONE are
// raised, and no beat past the failing frame is read. Then a load and an
// injection share the master with an error in one of them.
void test_errors_inject_read() {
  const Case &c = load_case(case_name("main256"));
  const int frames = 3, tiles = 4;
  const uint32_t vector_bytes = 128, frame_bytes = vector_bytes * tiles;
  const uint32_t base = kInject + kNearBoundary;
  const uint32_t bytes = frame_bytes * frames;
  const int scenes = scene_frames(c);
  bring_up();
  start_case(c, c.ens[0]);
  send_frame(c.frames[0], traffic());
  settle();
  std::vector<uint8_t> vectors(c.inject.begin(), c.inject.begin() + bytes);
  mem_put(base, vectors);
  wr(HBD_REG_INJ_ADDR, base);
  wr(HBD_REG_INJ_FRAMES, frames);
  wr(HBD_REG_INJ_TILES, tiles);

  auto seen = std::make_shared<InjectSeen>();
  on_record([seen](const Record &r) {
    if (!r.okay || !(rec_flags(r) & 1) || r.w[1] < seen->first_frame) return;
    if (rec_type(r) == 1) seen->tiles[r.w[1]].insert(rec_tile(r));
    if (rec_type(r) == 2) seen->frames.insert(r.w[1]);
  });
  auto run = [&](const char *what, uint32_t fail_addr, int resp, const Place *place) {
    seen->first_frame = rd(HBD_REG_FRAME_NUM) + 1;
    seen->tiles.clear();
    seen->frames.clear();
    uint32_t injected = rd(HBD_REG_CNT_INJECTED);
    if (resp) mem_error_resp(fail_addr, 16, resp);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_INJ_ERR) | HBD_BIT(HBD_IRQ_INJ_DONE));
    read_log_clear();
    ctrl(HBD_CTRL_INJECT);
    wait_inject();
    drain(200000);
    if (resp) mem_error_resp(fail_addr, 16, kOkay);
    if (place) check_served(what, *place, resp);

    // expected outcome by the rules
    uint32_t offset = resp ? fail_addr - base : bytes;
    uint32_t failing = offset / frame_bytes;  // frame of the failing beat, frames when none fails
    uint32_t whole = (offset % frame_bytes) / vector_bytes;
    uint32_t decided = failing < (uint32_t)frames ? failing : (uint32_t)frames;
    uint32_t status = rd(HBD_REG_INJ_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    check((status & 0xFFFFu) == decided && (status >> HBD_INJ_ERR_BIT & 1) == (resp ? 1u : 0u),
          "%s: INJ_STATUS 0x%08x, %u frames decided and ERR %d expected", what, status, decided, resp ? 1 : 0);
    check(rd(HBD_REG_CNT_INJECTED) == injected + decided, "%s: CNT_INJECTED did not rise by %u", what, decided);
    check((irq & HBD_BIT(HBD_IRQ_INJ_DONE)) && ((irq >> HBD_IRQ_INJ_ERR & 1) == (resp ? 1u : 0u)),
          "%s: IRQ_STATUS 0x%04x", what, irq);
    for (uint32_t f = 0; f < (uint32_t)frames; f++) {
      uint32_t number = seen->first_frame + f;
      size_t want_tiles = f < failing ? (size_t)tiles : f == failing ? whole : 0;
      bool want_frame = f < failing;
      check(seen->tiles[number].size() == want_tiles && seen->frames.count(number) == (want_frame ? 1u : 0u),
            "%s: injected frame %u has %zu tile records and %s frame record, %zu and %s expected", what, f,
            seen->tiles[number].size(), seen->frames.count(number) ? "a" : "no", want_tiles,
            want_frame ? "one" : "none");
    }
    uint32_t limit = base + frame_bytes * (failing < (uint32_t)frames ? failing + 1 : (uint32_t)frames);
    for (const auto &b : read_bursts())
      if (b.addr >= base && b.addr < base + bytes)
        check(b.addr + 16u * (uint32_t)b.beats <= limit,
              "%s: burst at 0x%08x of %d beats reads past the failing frame, which ends at 0x%08x", what, b.addr,
              b.beats, limit);
  };

  run("clean injection", 0, kOkay, nullptr);
  const std::vector<ReadBurst> bursts = bursts_in(base, bytes);
  info("injection from 0x%08x: %zu read bursts", base, bursts.size());
  int trial = 0;
  for (const Place &p : burst_places(bursts))
    for (int resp : {kSlverr, kDecerr, kExokay}) {
      if (resp == kExokay && trial % 3) continue;
      trial++;
      char what[160];
      std::snprintf(what, sizeof(what), "%s on the %s (injection beat %u)", resp_name(resp), p.what,
                    (p.addr - base) / 16u);
      run(what, p.addr, resp, &p);
      send_frame(c.frames[(size_t)(trial % scenes)], back_to_back(200));
      settle();
    }
  // DECERR on the last beat of a vector in the middle frame
  uint32_t vector_end = base + frame_bytes + 2 * vector_bytes + 7 * 16;
  run("DECERR on the last beat of vector 2 of frame 1", vector_end, kDecerr, nullptr);

  // a load and an injection at once, an error in one of them
  const std::vector<uint8_t> &image = c.ens[1].image;
  mem_put(kImageB, image);
  wr(HBD_REG_MODEL_ADDR, kImageB);
  wr(HBD_REG_MODEL_LEN, (uint32_t)image.size());
  for (int failing_load = 0; failing_load < 2; failing_load++) {
    uint32_t fail = failing_load ? kImageB + 16u * 300u : base + frame_bytes + 16u * 9u;
    mem_error_resp(fail, 16, failing_load ? kDecerr : kSlverr);
    seen->first_frame = rd(HBD_REG_FRAME_NUM) + 1;
    seen->tiles.clear();
    seen->frames.clear();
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
    settle();
    drain(200000);
    mem_error_resp(fail, 16, kOkay);
    uint32_t cause = rd(HBD_REG_LOAD_STATUS) & 0xF;
    uint32_t status = rd(HBD_REG_INJ_STATUS);
    uint32_t frames_done = failing_load ? (uint32_t)frames : 1u;
    check(cause == (failing_load ? 6u : 0u), "%s error beside the other: load cause %u",
          failing_load ? "load" : "injection", cause);
    check((status & 0xFFFFu) == frames_done && (status >> HBD_INJ_ERR_BIT & 1) == (failing_load ? 0u : 1u),
          "%s error beside the other: INJ_STATUS 0x%08x", failing_load ? "load" : "injection", status);
    check(seen->frames.size() == frames_done, "%s error beside the other: %zu injected frame records, %u expected",
          failing_load ? "load" : "injection", seen->frames.size(), frames_done);
    rd(HBD_REG_MODEL_ID1);
    rd(HBD_REG_STATUS);
  }
  send_frame(c.frames[1], traffic());
  closing_checks();
}

// WRITE ERRORS ON RECORDS
// Frame records alone (mode 1), one a frame and each written long before
// the next is made, into a ring of four slots, which holds three records.
// With no reader the last free slot takes an SLVERR and then a DECERR
// before a record lands there, and the ring then fills so the next record
// is dropped. With a reader running, errors land on the last slot and on
// slot 0 after the wrap. Then every record of a mode 2 frame fails. Each
// record's slot and each counter are checked against the rules as well as
// the model: the write pointer moves only on OKAY and a failed record's
// slot takes the next record.
void test_errors_write() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int scenes = scene_frames(c);
  const uint32_t slots = 4;
  bring_up(0);
  ring_setup(kRing, slots);
  start_case(c, e, kAlwaysHit, 1);

  struct Expect {
    uint32_t slots = 0;
    uint32_t okay = 0;  // records written with OKAY since the ring was set up
    uint32_t failed = 0;
  };
  auto expect = std::make_shared<Expect>();
  expect->slots = slots;
  on_record([expect](const Record &r) {
    uint32_t want = expect->okay % expect->slots;
    check(r.slot == want, "record of frame %u written to slot %u, slot %u expected", r.w[1], r.slot, want);
    if (r.okay)
      expect->okay++;
    else
      expect->failed++;
  });

  uint32_t failed = rd(HBD_REG_CNT_REC_FAILED);
  uint32_t overflow = rd(HBD_REG_CNT_REC_OVERFLOW);
  int n = 0;
  // One frame whose record gets resp, or is dropped as overflow. A response
  // planned for a dropped record stays planned for the next burst.
  auto frame = [&](int resp, bool dropped, const char *what) {
    uint64_t burst = writes_seen() + 1;
    if (resp != kOkay) fail_write_resp(burst, resp);
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_REC_ERR) | HBD_BIT(HBD_IRQ_REC_DONE) | HBD_BIT(HBD_IRQ_REC_OVF));
    uint32_t okay_before = expect->okay;
    send_frame(c.frames[(size_t)(n++ % scenes)], back_to_back(100));
    settle();
    drain(200000);
    wait(400);
    bool fails = resp != kOkay && !dropped;
    if (fails) failed++;
    if (dropped) overflow++;
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t wrp = rd(HBD_REG_RING_WR);
    check(rd(HBD_REG_CNT_REC_FAILED) == failed && rd(HBD_REG_CNT_REC_OVERFLOW) == overflow,
          "%s: CNT_REC_FAILED or CNT_REC_OVERFLOW off", what);
    check(wrp == expect->okay % slots, "%s: RING_WR %u, %u expected", what, wrp, expect->okay % slots);
    bool written = expect->okay != okay_before;
    check(written == (!dropped && resp == kOkay), "%s: record %s", what, written ? "written" : "not written");
    check(((irq >> HBD_IRQ_REC_ERR & 1) != 0) == fails && ((irq >> HBD_IRQ_REC_OVF & 1) != 0) == dropped &&
              ((irq >> HBD_IRQ_REC_DONE & 1) != 0) == written,
          "%s: IRQ_STATUS 0x%04x", what, irq);
    uint32_t made = rd(HBD_REG_CNT_REC_MADE), ok = rd(HBD_REG_CNT_REC_WRITTEN), inflight = rd(HBD_REG_REC_INFLIGHT);
    check(made == ok + overflow + failed + inflight, "%s: CNT_REC_MADE %u against %u + %u + %u + %u", what, made, ok,
          overflow, failed, inflight);
  };

  // ring filling with no reader
  frame(kOkay, false, "slot 0");
  frame(kOkay, false, "slot 1");
  frame(kSlverr, false, "SLVERR on the last free slot");
  frame(kDecerr, false, "DECERR on the last free slot again");
  frame(kOkay, false, "the last free slot written");
  frame(kOkay, true, "ring full");
  frame(kDecerr, true, "ring full with an error planned");

  // a reader frees the slots, and errors meet the wrap
  ring_reader(150);
  frame(kDecerr, false, "DECERR on the last slot");
  frame(kOkay, false, "the last slot written");
  frame(kSlverr, false, "SLVERR on slot 0 after the wrap");
  frame(kExokay, false, "EXOKAY on slot 0 after the wrap");
  frame(kOkay, false, "slot 0 written after the wrap");

  // Every record of a mode 2 frame fails. A large ring keeps the band's
  // records clear of overflow, whose timing the ports do not show.
  ring_setup(kRing, kRingSlots);
  expect->slots = kRingSlots;
  expect->okay = 0;
  const int tiles = (int)(case_value(c, "tiles_x") * case_value(c, "tiles_y"));
  write_set(c, e, kAlwaysHit, 2);
  ctrl(HBD_CTRL_APPLY);
  uint64_t first = writes_seen() + 1;
  for (int i = 0; i <= tiles; i++) fail_write_resp(first + (uint64_t)i, i % 2 ? kDecerr : kSlverr);
  send_frame(c.frames[(size_t)(n++ % scenes)], traffic());
  settle();
  drain(200000);
  wait(400);
  failed += (uint32_t)tiles + 1;
  uint32_t count = rd(HBD_REG_CNT_REC_FAILED);
  check(count == failed && rd(HBD_REG_RING_WR) == 0, "every record of a frame failing: CNT_REC_FAILED %u, %u expected",
        count, failed);
  send_frame(c.frames[(size_t)(n++ % scenes)], traffic());
  closing_checks();
  check(expect->failed == failed, "%u failed responses seen, %u planned", expect->failed, failed);
}

// MALFORMED PIXEL STREAMS
// Every frame hits, so a frame that is accepted triggers and a discarded
// one never does. Each glitch is followed by a clean frame, and the
// counters are checked against the ingress rules after every step, beside
// the model's compare of records, history and triggers.
void test_errors_stream() {
  const Case &c = load_case(case_name("main256"));
  const int scenes = scene_frames(c);
  const int beats = c.width / 4;
  const int tile = 1 << case_value(c, "tile_log2");
  auto frame = [&c, scenes](int i) { return c.frames[(size_t)(i % scenes)]; };
  bring_up();
  start_case(c, c.ens[0], kAlwaysHit);
  send_frame(frame(0), traffic());
  settle();

  struct Counts {
    uint32_t accepted, shorts, longs, missing, stray, number;
  };
  auto counts = [] {
    return Counts{rd(HBD_REG_CNT_ACCEPTED), rd(HBD_REG_CNT_SHORT), rd(HBD_REG_CNT_LONG), rd(HBD_REG_CNT_MISSING),
                  rd(HBD_REG_CNT_STRAY), rd(HBD_REG_FRAME_NUM)};
  };
  Counts want = counts();
  auto step = [&](const char *what, int accepted, int shorts, int longs, int missing, int stray, int starts) {
    settle();
    drain(200000);
    want.accepted += (uint32_t)accepted;
    want.shorts += (uint32_t)shorts;
    want.longs += (uint32_t)longs;
    want.missing += (uint32_t)missing;
    want.stray += (uint32_t)stray;
    want.number += (uint32_t)starts;
    Counts got = counts();
    check(got.accepted == want.accepted && got.shorts == want.shorts && got.longs == want.longs &&
              got.missing == want.missing && got.stray == want.stray && got.number == want.number,
          "%s: accepted %u short %u long %u missing %u stray %u frame %u, expected %u %u %u %u %u %u", what,
          got.accepted, got.shorts, got.longs, got.missing, got.stray, got.number, want.accepted, want.shorts,
          want.longs, want.missing, want.stray, want.number);
  };

  // tuser in the middle of a middle line, the old line going on to its tlast
  {
    std::vector<Beat> b = frame_beats(*frame(1), tile + 6);
    b.resize((size_t)(beats * (tile + 5) + 9));
    b[(size_t)(beats * (tile + 5) + 7)].user = true;
    std::vector<Beat> rest = frame_beats(*frame(2), tile + 8);
    b.insert(b.end(), rest.begin() + beats * (tile + 5) + 9, rest.end());
    send_beats(b, back_to_back(200));
    send_frame(frame(3), traffic());
    // the new frame's line 0 ends at the old line's tlast, and the lines after it are stray
    step("tuser in mid-line, the old line going on", 1, 1, 0, 1, 2 * beats, 3);
  }

  // tuser in the middle of a middle line, starting a whole frame there
  {
    std::vector<Beat> b = frame_beats(*frame(4), tile + 6);
    b.resize((size_t)(beats * (tile + 5) + 11));
    std::vector<Beat> whole = frame_beats(*frame(5), -1);
    b.insert(b.end(), whole.begin(), whole.end());
    send_beats(b, back_to_back(300));
    step("tuser in mid-line starting a whole frame", 1, 0, 0, 1, 0, 2);
  }

  // the last line missing, a long pause, then the next frame
  {
    StreamOpts o = back_to_back(4 * (int)build.latency);
    o.lines = c.height - 1;
    send_frame(frame(6), o);
    wait_stream();
    uint32_t status = rd(HBD_REG_STATUS);
    check(status & HBD_BIT(HBD_STAT_IN_FRAME), "STATUS 0x%08x: frame without its last line not open", status);
    send_frame(frame(7), traffic());
    step("last line missing", 1, 0, 0, 1, 0, 2);
  }

  // the last beat of the frame missing, with no tlast on the beat before it
  {
    std::vector<Beat> b = frame_beats(*frame(0), -1);
    b.pop_back();
    send_beats(b, back_to_back(300));
    send_frame(frame(1), traffic());
    step("last beat missing", 1, 0, 0, 1, 0, 2);
  }

  // the last line one beat long
  {
    StreamOpts o = back_to_back(200);
    o.long_line = c.height - 1;
    o.long_extra = 1;
    send_frame(frame(2), o);
    send_frame(frame(3), traffic());
    step("last line one beat long", 1, 0, 1, 0, 1, 2);
  }

  // tlast one beat early on the last line, and on beat 0 of a middle line
  {
    StreamOpts o = back_to_back(200);
    o.short_line = c.height - 1;
    o.short_beat = beats - 2;
    send_frame(frame(4), o);
    o.short_line = c.height / 2 + 1;
    o.short_beat = 0;
    o.lines = c.height / 2 + 4;
    send_frame(frame(5), o);
    send_frame(frame(6), traffic());
    step("tlast one beat early on the last line and on beat 0 of a middle line", 1, 2, 0, 0, 2 * beats, 3);
  }

  // tvalid low for longer than L in the middle of the last band's line and
  // before the frame's last beat
  {
    std::vector<Beat> b = frame_beats(*frame(7), -1);
    size_t mid = (size_t)beats * (size_t)(c.height - tile / 2) + (size_t)(beats / 2);
    std::vector<Beat> part1(b.begin(), b.begin() + (long)mid);
    std::vector<Beat> part2(b.begin() + (long)mid, b.end() - 1);
    std::vector<Beat> part3(b.end() - 1, b.end());
    uint64_t before = triggers_expected();
    send_beats(part1, back_to_back(0));
    send_idle(3 * (int)build.latency);
    send_beats(part2, back_to_back(0));
    send_idle(2 * (int)build.latency);
    send_beats(part3, back_to_back(300));
    step("long tvalid gaps", 1, 0, 0, 0, 0, 1);
    check(triggers_expected() == before + 1, "the frame with long tvalid gaps was not expected to trigger");
  }

  send_frame(frame(0), traffic());
  closing_checks();
}

// REGISTER ERRORS
// PSLVERR on writes to read-only and unlisted offsets with every strobe
// pattern and with address bits 1:0 set, none on a read-write register
// written with no strobe. Then shadow writes that meet the tuser beat of a
// frame that takes an apply: FRAME_W on that edge is part of the set, so a
// frame of the new width is accepted, and one edge later it is not, so the
// frame is a short line. A write on that edge also makes a refused set
// valid, and a second CTRL.APPLY while one is pending is taken once.
void test_errors_registers() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  bring_up();
  start_case(c, e);
  send_frame(c.frames[0], traffic());
  settle();

  const uint32_t read_only[] = {HBD_REG_ID,      HBD_REG_STATUS,       HBD_REG_LOAD_STATUS, HBD_REG_FRAME_NUM,
                                HBD_REG_RING_WR, HBD_REG_TS_LO,        HBD_REG_CNT_ACCEPTED, HBD_REG_CNT_DECIDED,
                                HBD_REG_CNT_TRIG_LATE, HBD_LIVE(HBD_REG_FRAME_W), HBD_LIVE(HBD_REG_TRIG_WIDTH)};
  const uint32_t unlisted[] = {0x00C, 0x084, 0x0E0, 0x1FC, 0x250, 0xFFC};
  for (uint32_t a : read_only)
    for (uint32_t strb : {0x0u, 0x1u, 0x8u, 0xFu}) {
      check(!wr(a | (strb & 3u), 0xFFFFFFFFu, strb), "write to read-only 0x%03x with strobes 0x%x completed without PSLVERR",
            a | (strb & 3u), strb);
      rd(a);
    }
  for (uint32_t a : unlisted)
    for (uint32_t strb : {0x0u, 0x6u, 0xFu}) {
      check(!wr(a | 3u, 0xA5A5A5A5u, strb), "write to unlisted 0x%03x with strobes 0x%x completed without PSLVERR",
            a | 3u, strb);
      rd(a | 1u);
    }
  wr(HBD_REG_SCRUB_INT, 0);
  check(wr(HBD_REG_SCRUB_INT, 0xFFFFFFFFu, 0x0), "write to SCRUB_INT with no strobe refused");
  check(rd(HBD_REG_SCRUB_INT) == 0, "write to SCRUB_INT with no strobe changed it");
  check(wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_HIST_CLR), 0x0), "write to CTRL with no strobe refused");
  check(!(rd(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_HIST_PEND)), "CTRL written with no strobe requested a history reset");

  // FRAME_W on the tuser edge of the frame that takes the apply
  const int narrow = c.width / 2;
  auto cut = [&c](int w) {
    auto f = std::make_shared<Frame>();
    f->w = w;
    f->h = c.height;
    f->pix.resize((size_t)w * (size_t)c.height);
    for (int y = 0; y < c.height; y++)
      for (int x = 0; x < w; x++) f->pix[(size_t)y * (size_t)w + (size_t)x] = c.frames[1]->pix[(size_t)y * (size_t)c.width + (size_t)x];
    return FramePtr(f);
  };
  const FramePtr small = cut(narrow);
  wr(HBD_REG_TILES_X, (uint32_t)(narrow >> case_value(c, "tile_log2")));
  ctrl(HBD_CTRL_APPLY);
  uint32_t accepted = rd(HBD_REG_CNT_ACCEPTED), shorts = rd(HBD_REG_CNT_SHORT);
  int tag = send_frame(small, back_to_back(300));
  wr_at(HBD_REG_FRAME_W, (uint32_t)narrow, tag, 0, 0, 0);
  settle();
  check(rd(HBD_REG_CNT_ACCEPTED) == accepted + 1 && rd(HBD_REG_CNT_SHORT) == shorts,
        "FRAME_W written on the tuser edge of the applying frame: frame of width %d not accepted", narrow);
  check(rd(HBD_LIVE(HBD_REG_FRAME_W)) == (uint32_t)narrow, "FRAME_W written on the tuser edge not applied");

  // one edge later it waits for the next apply
  ctrl(HBD_CTRL_APPLY);
  tag = send_frame(small, back_to_back(300));
  wr_at(HBD_REG_FRAME_W, (uint32_t)c.width, tag, 0, 0, 1);
  settle();
  check(rd(HBD_LIVE(HBD_REG_FRAME_W)) == (uint32_t)narrow, "FRAME_W written after the tuser edge applied");
  check(rd(HBD_REG_CNT_ACCEPTED) == accepted + 2, "frame of width %d after a late FRAME_W write not accepted", narrow);
  ctrl(HBD_CTRL_APPLY);
  tag = send_frame(small, back_to_back(300));
  settle();
  check(rd(HBD_REG_CNT_SHORT) == shorts + 1 && rd(HBD_LIVE(HBD_REG_FRAME_W)) == (uint32_t)c.width,
        "frame of width %d under FRAME_W %d not discarded as a short line", narrow, c.width);

  // a refused set made valid on the tuser edge
  uint32_t refused = rd(HBD_REG_CNT_APPLY_REF);
  wr(HBD_REG_TILES_X, 9);
  ctrl(HBD_CTRL_APPLY);
  ctrl(HBD_CTRL_APPLY);
  tag = send_frame(c.frames[2], back_to_back(300));
  wr_at(HBD_REG_TILES_X, (uint32_t)case_value(c, "tiles_x"), tag, 0, 0, 0);
  settle();
  check(rd(HBD_REG_CNT_APPLY_REF) == refused, "set made valid on the tuser edge refused");
  check(rd(HBD_LIVE(HBD_REG_TILES_X)) == (uint32_t)case_value(c, "tiles_x"), "TILES_X written on the tuser edge not live");
  check(!(rd(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_APPLY_PEND)), "apply still pending after its frame");
  send_frame(c.frames[3], traffic());
  closing_checks();
}

// MODEL-IMAGE ERRORS
// Every header field broken on its own with the CRC made good, including
// values that agree with the rule in their low bits only, the CRC broken in
// each of its bytes and in the body, and MODEL_LEN at and around its
// limits. Each must report its cause with bank 1 EMPTY. Images at the
// limits of every rule must load and score. A fault armed in ECC_INJ stays
// armed through a load refused for its length and is written by the next
// good load.
void test_errors_image() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &live = c.ens[0];
  const std::vector<uint8_t> &good = c.ens[1].image;
  const uint32_t size = (uint32_t)good.size();
  const int scenes = scene_frames(c);
  bring_up();
  start_case(c, live);
  send_frame(c.frames[0], traffic());
  settle();

  struct Trial {
    const char *what;
    std::vector<std::pair<int, uint32_t>> header;
    bool reseal;
    int flip;        // byte of the image flipped after sealing, -1 for none
    int64_t length;  // MODEL_LEN, -1 for the image size
    int cause;
  };
  const uint32_t trees = (uint32_t)build.trees, depth = (uint32_t)build.depth;
  const int crc = (int)size - 16;
  const std::vector<Trial> trials = {
      {"magic 0", {{0, 0}}, true, -1, -1, 1},
      {"magic byte-swapped", {{0, 0x4842444Du}}, true, -1, -1, 1},
      {"format 0", {{1, 0}}, true, -1, -1, 1},
      {"format 0x80000001", {{1, 0x80000001u}}, true, -1, -1, 1},
      {"trees 0", {{2, 0}}, true, -1, -1, 2},
      {"trees one less", {{2, trees - 1}}, true, -1, -1, 2},
      {"trees half", {{2, trees / 2}}, true, -1, -1, 2},
      {"trees with bit 16 set", {{2, trees | 0x10000u}}, true, -1, -1, 2},
      {"depth 0", {{3, 0}}, true, -1, -1, 2},
      {"depth one less", {{3, depth - 1}}, true, -1, -1, 2},
      {"depth with bit 31 set", {{3, depth | 0x80000000u}}, true, -1, -1, 2},
      {"classes 0xFFFFFFFF", {{4, 0xFFFFFFFFu}}, true, -1, -1, 3},
      {"classes 0x80000001", {{4, 0x80000001u}}, true, -1, -1, 3},
      {"base 0 at 2^23", {{6, 0x00800000u}}, true, -1, -1, 3},
      {"base 1 below -2^23", {{7, 0xFF7FFFFFu}}, true, -1, -1, 3},
      {"base 2 with bit 31 alone", {{8, 0x80000000u}}, true, -1, -1, 3},
      {"base 3 with bit 24 set", {{9, 0x01000000u}}, true, -1, -1, 3},
      {"base 3 sign bits mixed", {{9, 0x7F800000u}}, true, -1, -1, 3},
      {"CRC byte 0", {}, true, crc, -1, 5},
      {"CRC byte 1", {}, true, crc + 1, -1, 5},
      {"CRC byte 2", {}, true, crc + 2, -1, 5},
      {"CRC byte 3", {}, true, crc + 3, -1, 5},
      {"last beat bit 127", {}, true, crc + 15, -1, 5},
      {"a body byte", {}, true, 64 + 37, -1, 5},
      {"a reserved header word with the old CRC", {{12, 0x12345678u}}, false, -1, -1, 5},
      {"MODEL_LEN 0", {}, true, -1, 0, 4},
      {"MODEL_LEN 16", {}, true, -1, 16, 4},
      {"MODEL_LEN one byte short", {}, true, -1, (int64_t)size - 1, 4},
      {"MODEL_LEN one byte long", {}, true, -1, (int64_t)size + 1, 4},
      {"MODEL_LEN 2^16 long", {}, true, -1, (int64_t)size + 0x10000, 4},
      {"MODEL_LEN 0xFFFFFFF0", {}, true, -1, 0xFFFFFFF0ll, 4},
      {"MODEL_LEN 0xFFFFFFFF", {}, true, -1, 0xFFFFFFFFll, 4},
  };

  int n = 1;
  uint32_t errors = rd(HBD_REG_CNT_LOADS_ERR);
  for (const auto &t : trials) {
    std::vector<uint8_t> image = good;
    for (const auto &h : t.header) put_word(image, 4 * (size_t)h.first, h.second);
    if (t.reseal) seal(image);
    if (t.flip >= 0) image[(size_t)t.flip] ^= 0x80;
    wr(HBD_REG_IRQ_STATUS, HBD_BIT(HBD_IRQ_LOAD_ERR) | HBD_BIT(HBD_IRQ_LOAD_DONE));
    mem_put(kImageB, image);
    wr(HBD_REG_MODEL_ADDR, kImageB);
    wr(HBD_REG_MODEL_LEN, t.length < 0 ? size : (uint32_t)t.length);
    ctrl(HBD_CTRL_LOAD);
    wait_load();
    errors++;
    uint32_t status = rd(HBD_REG_LOAD_STATUS);
    uint32_t irq = rd(HBD_REG_IRQ_STATUS);
    uint32_t banks = rd(HBD_REG_STATUS);
    check((status & 0xF) == (uint32_t)t.cause && (status >> HBD_LOAD_BANK_BIT & 1) == 1,
          "%s: LOAD_STATUS 0x%03x, cause %d in bank 1 expected", t.what, status, t.cause);
    check(rd(HBD_REG_CNT_LOADS_ERR) == errors, "%s: CNT_LOADS_ERR not %u", t.what, errors);
    check((irq & HBD_BIT(HBD_IRQ_LOAD_ERR)) && !(irq & HBD_BIT(HBD_IRQ_LOAD_DONE)), "%s: IRQ_STATUS 0x%04x", t.what,
          irq);
    check(bank_state(banks, 0) == 3 && bank_state(banks, 1) == 0 && rd(HBD_REG_MODEL_ID1) == 0,
          "%s: STATUS 0x%08x, bank 0 LIVE and bank 1 EMPTY expected", t.what, banks);
    if (n % 6 == 0) {
      send_frame(c.frames[(size_t)(n % scenes)], back_to_back(200));
      settle();
    }
    n++;
  }

  // images on the limits of every rule: one class, bases at both ends of
  // 24 bits, reserved words and the model ID all ones
  std::vector<uint8_t> edge = good;
  put_word(edge, 16, 1);
  put_word(edge, 20, 0xFFFFFFFFu);
  put_word(edge, 24, 0x007FFFFFu);
  put_word(edge, 28, 0xFF800000u);
  put_word(edge, 32, 0xFFFFFFFFu);
  put_word(edge, 36, 0);
  for (int w = 10; w < 16; w++) put_word(edge, 4 * (size_t)w, 0xFFFFFFFFu - (uint32_t)w);
  seal(edge);
  load(kImageB, edge);
  check((rd(HBD_REG_LOAD_STATUS) & 0xF) == 0 && rd(HBD_REG_MODEL_ID1) == 0xFFFFFFFFu,
        "image on the limits of every header rule refused");
  ctrl(HBD_CTRL_SWAP);
  send_frame(c.frames[(size_t)(n++ % scenes)], traffic());
  settle();
  rd(HBD_REG_MODEL_ID1);

  std::vector<uint8_t> four = good;
  put_word(four, 16, 4);
  put_word(four, 20, 0);
  put_word(four, 24, 0xFFFFFFFFu);
  put_word(four, 28, 1);
  put_word(four, 32, 0x00400000u);
  put_word(four, 36, 0xFFC00000u);
  seal(four);
  load(kImageA, four);
  check((rd(HBD_REG_LOAD_STATUS) & 0xF) == 0 && bank_state(rd(HBD_REG_STATUS), 0) == 2,
        "four-class image with model ID 0 refused");
  ctrl(HBD_CTRL_SWAP);
  send_frame(c.frames[(size_t)(n++ % scenes)], traffic());
  settle();

  // a fault armed across a load refused for its length
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, ecc_fault(7, -1));
  load(kImageB, good, size + 16);
  check((rd(HBD_REG_LOAD_STATUS) & 0xF) == 4, "load 16 bytes long not refused for its length");
  check(rd(HBD_REG_ECC_INJ) & HBD_BIT(HBD_ECC_INJ_ARM), "ECC_INJ.ARM cleared by a load refused for its length");
  uint32_t corrected = rd(HBD_REG_CNT_ECC_CORR);
  load(kImageB, good);
  check(!(rd(HBD_REG_ECC_INJ) & HBD_BIT(HBD_ECC_INJ_ARM)), "ECC_INJ.ARM still set after a good load");
  ctrl(HBD_CTRL_SWAP);
  int tag = send_frame(c.frames[(size_t)(n++ % scenes)], traffic());
  settle();
  drain(200000);
  uint32_t tiles = (uint32_t)(case_value(c, "tiles_x") * case_value(c, "tiles_y"));
  check(frame_number(tag) != 0 && rd(HBD_REG_CNT_ECC_CORR) == corrected + tiles,
        "single-bit fault in the root of tree 0: CNT_ECC_CORR %u, %u expected", rd_raw(HBD_REG_CNT_ECC_CORR),
        corrected + tiles);
  closing_checks();
}

// ECC ERRORS
// Faults planted through ECC_INJ in both banks, with the scrubber off so
// that every count is exact. Injected vectors choose the leaf each tile
// reaches, so the tiles that read a faulty leaf are known here from the
// model's tree walk. A double-bit fault in a leaf of bank 1 marks exactly
// those tiles invalid, a single-bit fault in bank 0 is corrected once per
// tile, a double-bit fault in check bits alone is uncorrectable, and a
// swap on the tuser beat after a frame under a corrupt bank makes only
// the later frame valid. The corrupt bit survives a failed load into its
// bank and clears at a good one. A fault named past the last body word is
// never written.
void test_errors_ecc() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e0 = c.ens[0];
  const Ensemble &e1 = c.ens[1];
  const int scenes = scene_frames(c);
  const int tiles = 4;
  auto frame = [&c, scenes](int i) { return c.frames[(size_t)(i % scenes)]; };
  bring_up();
  start_case(c, e0, kAlwaysHit);
  wr(HBD_REG_SCRUB_INT, 0);
  send_frame(frame(0), traffic());
  settle();

  std::vector<uint8_t> vectors(c.inject.begin(), c.inject.begin() + 128 * tiles);
  mem_put(kInject, vectors);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 1);
  wr(HBD_REG_INJ_TILES, tiles);
  std::vector<std::vector<int32_t>> feat((size_t)tiles, std::vector<int32_t>(32));
  for (int t = 0; t < tiles; t++)
    for (int i = 0; i < 32; i++) {
      uint32_t w = 0;
      for (int b = 0; b < 4; b++) w |= (uint32_t)vectors[(size_t)(128 * t + 4 * i + b)] << (8 * b);
      feat[(size_t)t][(size_t)i] = (int32_t)((w & 0xFFFFFFu) ^ 0x800000u) - 0x800000;
    }

  struct Seen {
    uint32_t from = 0;
    std::map<int, uint32_t> tile_flags;
    int frames = 0;
    uint32_t frame_flags = 0;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen](const Record &r) {
    if (!r.okay || !(rec_flags(r) & 1) || r.w[1] < seen->from) return;
    if (rec_type(r) == 1) seen->tile_flags[rec_tile(r)] = rec_flags(r);
    if (rec_type(r) == 2) {
      seen->frames++;
      seen->frame_flags = rec_flags(r);
    }
  });
  // one injected frame; bad holds the tiles that must read an uncorrectable word
  auto inject = [&](const char *what, const std::set<int> &bad) {
    seen->from = rd(HBD_REG_FRAME_NUM) + 1;
    seen->tile_flags.clear();
    seen->frames = 0;
    ctrl(HBD_CTRL_INJECT);
    wait_inject();
    drain(200000);
    check(seen->frames == 1 && seen->tile_flags.size() == (size_t)tiles, "%s: %d frame and %zu tile records", what,
          seen->frames, seen->tile_flags.size());
    for (const auto &t : seen->tile_flags) {
      bool want = bad.count(t.first) != 0;
      check(((t.second & 0x42u) == 0x42u) == want && ((t.second & 0x42u) == 0) == !want,
            "%s: tile %d flags 0x%02x, %s expected", what, t.first, t.second, want ? "invalid and uncorrectable" : "valid");
    }
    bool frame_bad = !bad.empty();
    check(((seen->frame_flags & 0x42u) == 0x42u) == frame_bad, "%s: frame flags 0x%02x", what, seen->frame_flags);
  };

  // double-bit fault in bank 1, in the leaf tile 0 reaches in the first
  // tree where some other tile reaches another leaf
  int tree = 0, leaf = 0;
  std::set<int> readers;
  for (tree = 0; tree < build.trees; tree++) {
    leaf = hbd_ref_ens_leaf(&e1.ens, tree, feat[0].data());
    readers.clear();
    for (int t = 0; t < tiles; t++)
      if (hbd_ref_ens_leaf(&e1.ens, tree, feat[(size_t)t].data()) == leaf) readers.insert(t);
    if (readers.size() < (size_t)tiles) break;
  }
  check(tree < build.trees, "no tree sends the injected tiles to different leaves");
  info("leaf %d of tree %d is reached by %zu of %d injected tiles", leaf, tree, readers.size(), tiles);
  uint32_t uncorrectable = rd(HBD_REG_CNT_ECC_UNCORR);
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)hbd_ref_word_index(build.trees, build.depth, leaf, tree));
  wr(HBD_REG_ECC_INJ, ecc_fault(0, 31));
  load(kImageB, e1.image);
  ctrl(HBD_CTRL_SWAP);
  inject("double-bit fault in a leaf of bank 1", readers);
  uint32_t status = rd(HBD_REG_STATUS);
  check((status >> HBD_STAT_CORRUPT1 & 1) && !(status >> HBD_STAT_CORRUPT0 & 1), "STATUS 0x%08x, bank 1 alone corrupt",
        status);
  check(rd(HBD_REG_CNT_ECC_UNCORR) == uncorrectable + (uint32_t)readers.size(),
        "CNT_ECC_UNCORR not raised once per tile that read the faulty leaf");

  // a pixel frame under the corrupt bank, then a swap to a clean bank 0 on
  // the next tuser beat
  load(kImageA, e0.image);
  uint64_t before = triggers_expected();
  int bad_frame = send_frame(frame(1), back_to_back(1));
  int good_frame = send_frame(frame(2), back_to_back(300));
  wr_at(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_SWAP), good_frame, 0, 0, 0);
  auto pixel_flags = std::make_shared<std::map<uint32_t, uint32_t>>();
  on_record([pixel_flags](const Record &r) {
    if (r.okay && rec_type(r) == 2 && !(rec_flags(r) & 1)) (*pixel_flags)[r.w[1]] = rec_flags(r);
  });
  settle();
  drain(200000);
  check(triggers_expected() == before + 1, "only the frame after the swap is expected to trigger");
  uint32_t under = (*pixel_flags)[frame_number(bad_frame)], after = (*pixel_flags)[frame_number(good_frame)];
  check((under & 0x02u) && !(after & 0x02u),
        "frames around the swap: flags 0x%02x under the corrupt bank, 0x%02x after the swap", under, after);
  status = rd(HBD_REG_STATUS);
  check(bank_state(status, 0) == 3 && bank_state(status, 1) == 0 && (status >> HBD_STAT_CORRUPT1 & 1),
        "STATUS 0x%08x after the swap, bank 1 EMPTY and still corrupt expected", status);

  // a failed load into bank 1 keeps its corrupt bit, a good one clears it
  std::vector<uint8_t> broken = e1.image;
  broken[broken.size() - 16] ^= 1;
  load(kImageB, broken);
  check((rd(HBD_REG_STATUS) >> HBD_STAT_CORRUPT1 & 1), "corrupt bit of bank 1 cleared by a failed load");
  // single-bit fault in the root of tree 2 of bank 1: every tile corrects it once
  uint32_t corrected = rd(HBD_REG_CNT_ECC_CORR);
  wr(HBD_REG_ECC_INJ_WORD, 2);
  wr(HBD_REG_ECC_INJ, ecc_fault(38, -1));
  load(kImageB, e1.image);
  check(!(rd(HBD_REG_STATUS) >> HBD_STAT_CORRUPT1 & 1), "corrupt bit of bank 1 not cleared by a good load");
  ctrl(HBD_CTRL_SWAP);
  inject("single-bit fault in check bit 38 of bank 1", {});
  check(rd(HBD_REG_CNT_ECC_CORR) == corrected + (uint32_t)tiles, "CNT_ECC_CORR not raised once per injected tile");

  // double-bit fault in two check bits of the root of tree 0 in bank 0
  wr(HBD_REG_ECC_INJ_WORD, 0);
  wr(HBD_REG_ECC_INJ, ecc_fault(32, 36));
  load(kImageA, e0.image);
  ctrl(HBD_CTRL_SWAP);
  inject("double-bit fault in check bits of bank 0", {0, 1, 2, 3});
  before = triggers_expected();
  send_frame(frame(3), traffic());
  settle();
  check(triggers_expected() == before, "a frame under a bank with an uncorrectable root expected to trigger");
  check(rd(HBD_REG_STATUS) >> HBD_STAT_CORRUPT0 & 1, "bank 0 not corrupt after an uncorrectable root");

  // single-bit fault in data bit 0 of the last body word, and a fault named
  // past the body, which no load writes
  corrected = rd(HBD_REG_CNT_ECC_CORR);
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)body_words() - 1);
  wr(HBD_REG_ECC_INJ, ecc_fault(0, 0));
  load(kImageB, e1.image);
  check(!(rd(HBD_REG_ECC_INJ) & HBD_BIT(HBD_ECC_INJ_ARM)), "fault in the last body word not written");
  ctrl(HBD_CTRL_SWAP);
  send_frame(frame(4), traffic());
  settle();
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)body_words());
  wr(HBD_REG_ECC_INJ, ecc_fault(3, 20));
  load(kImageA, e0.image);
  check(rd(HBD_REG_ECC_INJ) & HBD_BIT(HBD_ECC_INJ_ARM), "fault past the last body word cleared ARM");
  check(!(rd(HBD_REG_STATUS) >> HBD_STAT_CORRUPT0 & 1), "corrupt bit of bank 0 not cleared by a good load");
  ctrl(HBD_CTRL_SWAP);
  inject("fault named past the body", {});
  send_frame(frame(5), traffic());
  settle();
  rd(HBD_REG_CNT_ECC_CORR);
  rd(HBD_REG_CNT_ECC_UNCORR);
  wr(HBD_REG_ECC_INJ, 0);
  closing_checks();
}

// RESET IN MID-OPERATION
// rst_n is asserted while each kind of error is under way: a load whose
// last burst holds a DECERR, an injection whose third frame holds an
// SLVERR, a failing record write whose response is held, a frame open in a
// long tvalid gap after a long line, and a double-bit fault in a READY bank
// waiting for the scrubber. After each release every register must be back
// at reset, and the block is brought up again and scores frames against
// the reset model.
void test_errors_reset() {
  const Case &c = load_case(case_name("main256"));
  const int scenes = scene_frames(c);
  auto frame = [&c, scenes](int i) { return c.frames[(size_t)(i % scenes)]; };
  const std::vector<uint8_t> &image = c.ens[1].image;
  auto at_reset = [](const char *what) {
    static const uint32_t regs[] = {HBD_REG_STATUS,   HBD_REG_IRQ_STATUS, HBD_REG_LOAD_STATUS, HBD_REG_INJ_STATUS,
                                    HBD_REG_FRAME_NUM, HBD_REG_MODEL_ID0, HBD_REG_MODEL_ID1,  HBD_REG_RING_WR,
                                    HBD_REG_REC_INFLIGHT, HBD_REG_ECC_INJ, HBD_REG_SCRUB_INT};
    for (uint32_t a : regs) check(rd(a) == 0, "%s: register 0x%03x not 0 after the reset", what, a);
    for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4)
      check(rd(a) == 0, "%s: counter 0x%03x not 0 after the reset", what, a);
  };
  auto restart = [&](int j) {
    bring_up();
    start_case(c, c.ens[0], kAlwaysHit);
    send_frame(frame(j), traffic());
    settle();
  };

  // load with a DECERR in its last burst
  restart(0);
  const uint32_t last = kImageB + (uint32_t)image.size() - 16;
  mem_error_resp(last, 16, kDecerr);
  mem_put(kImageB, image);
  wr(HBD_REG_MODEL_ADDR, kImageB);
  wr(HBD_REG_MODEL_LEN, (uint32_t)image.size());
  ctrl(HBD_CTRL_LOAD);
  wait((uint64_t)image.size() / 32);
  check(busy(HBD_STAT_LOAD_BUSY), "load finished before the reset");
  reset(6);
  mem_error_resp(last, 16, kOkay);
  at_reset("reset during a load");

  // injection with an SLVERR in its third frame
  restart(1);
  mem_put(kInject, c.inject);
  wr(HBD_REG_INJ_ADDR, kInject);
  wr(HBD_REG_INJ_FRAMES, 3);
  wr(HBD_REG_INJ_TILES, 16);
  const uint32_t bad = kInject + 128u * 16u * 2u + 128u * 5u + 16u * 3u;
  mem_error(bad, 16, true);
  ctrl(HBD_CTRL_INJECT);
  wait(150);
  check(busy(HBD_STAT_INJ_ACTIVE), "injection finished before the reset");
  reset(4);
  mem_error(bad, 16, false);
  at_reset("reset during an injection");

  // failing record write with its response held
  restart(2);
  fail_write_resp(writes_seen() + 2, kSlverr);
  tb_records::hold_write(kHoldB);
  send_frame(frame(3), back_to_back(100));
  settle();
  check(rd_raw(HBD_REG_REC_INFLIGHT) != 0, "no record held before the reset");
  reset(5);
  tb_records::hold_write(0);
  fail_write_clear();
  at_reset("reset with a write response held");

  // a long line, then a frame left open in a long tvalid gap
  restart(4);
  StreamOpts o = back_to_back(0);
  o.long_line = 10;
  o.long_extra = 2;
  o.lines = 12;
  send_frame(frame(5), o);
  std::vector<Beat> open = frame_beats(*frame(6), 21);
  open.resize((size_t)(c.width / 4 * 20 + c.width / 8));
  send_beats(open, back_to_back(0));
  wait_stream();
  wait(1000);
  check(rd(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_IN_FRAME), "frame not open before the reset");
  reset(7);
  at_reset("reset in a tvalid gap");

  // double-bit fault in a READY bank that the scrubber has not reached yet
  restart(6);
  wr(HBD_REG_ECC_INJ_WORD, (uint32_t)body_words() - 1);
  wr(HBD_REG_ECC_INJ, ecc_fault(4, 9));
  load(kImageB, image);
  wr(HBD_REG_SCRUB_INT, 64);
  wait(500);
  reset(3);
  at_reset("reset before a scrubber find");

  restart(7);
  send_frame(frame(0), traffic());
  closing_checks();
}

}  // namespace tb_errors
