#include <cstdint>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

using namespace tb;

// WRITE CHANNEL HOLD
// Read by the write memory model every cycle: bit 0 holds AWREADY low, bit 1
// WREADY and bit 2 BVALID.
namespace {
int write_hold = 0;
}

extern "C" int tb_wr_hold() { return write_hold; }

namespace tb_records {

namespace {

const uint32_t kImage = 0x00100000u;
const uint32_t kRing = 0x00800000u;
const uint32_t kRingSlots = 1024;
const int kBuffer = 9;  // TILES_X_MAX + 1 records
const int kHoldAw = 1;
const int kHoldW = 2;
const int kHoldB = 4;

std::string case_name(const std::string &suffix) {
  const char *prefix = build.tile_max == 64     ? "top_small_"
                       : build.tile_max == 256  ? "top_middle_"
                       : build.tile_max == 1024 ? "top_large_"
                                                : "top_default_";
  return prefix + suffix;
}

void wait_load() {
  uint64_t start = now();
  wait(16);
  while (rd_raw(HBD_REG_STATUS) & HBD_BIT(HBD_STAT_LOAD_BUSY)) {
    if (now() - start > 600000) {
      check(false, "load still busy after 600000 cycles");
      return;
    }
    wait(32);
  }
  hbd_ref_load_done(model(), last_access_edge());
  rd(HBD_REG_LOAD_STATUS);
}

// Top-left corner of a frame, so that a one-tile frame still passes the
// frame-length rule of the largest L.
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

struct Geometry {
  int width;
  int height;
  int tile_log2;
  int tiles_x;
  int tiles_y;
};

void write_set(const Case &c, const Ensemble &e, const Geometry &g, int mode, bool all_hit) {
  wr(HBD_REG_FRAME_W, (uint32_t)g.width);
  wr(HBD_REG_FRAME_H, (uint32_t)g.height);
  wr(HBD_REG_TILE_LOG2, (uint32_t)g.tile_log2);
  wr(HBD_REG_GRID_X0, 0);
  wr(HBD_REG_GRID_Y0, 0);
  wr(HBD_REG_TILES_X, (uint32_t)g.tiles_x);
  wr(HBD_REG_TILES_Y, (uint32_t)g.tiles_y);
  wr(HBD_REG_PEDESTAL, (uint32_t)c.set.at("pedestal"));
  wr(HBD_REG_SAT_LEVEL, (uint32_t)c.set.at("sat_level"));
  wr(HBD_REG_BRIGHT_THR, (uint32_t)c.set.at("bright_thr"));
  for (int i = 0; i < 4; i++)
    wr(HBD_REG_CLASS_THR0 + 4u * (uint32_t)i, all_hit ? 0x80000000u : (uint32_t)e.thr[i]);
  wr(HBD_REG_PERSIST, 1u << HBD_PERSIST_K_LSB | 1u << HBD_PERSIST_N_LSB);
  wr(HBD_REG_RECORD_MODE, (uint32_t)mode);
  wr(HBD_REG_TRIG_WIDTH, 4);
}

struct Counts {
  uint32_t made, written, overflow, failed, inflight;
};

Counts counts() {
  Counts n;
  n.made = rd_raw(HBD_REG_CNT_REC_MADE);
  n.written = rd_raw(HBD_REG_CNT_REC_WRITTEN);
  n.overflow = rd_raw(HBD_REG_CNT_REC_OVERFLOW);
  n.failed = rd_raw(HBD_REG_CNT_REC_FAILED);
  n.inflight = rd_raw(HBD_REG_REC_INFLIGHT) & 0x1Fu;
  return n;
}

void identity(const Counts &n, const char *when) {
  check(n.made == n.written + n.overflow + n.failed + n.inflight,
        "%s: CNT_REC_MADE %u, written %u + overflow %u + failed %u + in flight %u", when, n.made,
        n.written, n.overflow, n.failed, n.inflight);
}

using RecordKey = std::pair<uint32_t, int>;  // frame number, tile (-1 for a frame record)

// One held window: the channels in hold stay held from before the first
// frame until every record of the window has been made, so the buffer fills
// with the first nine records and every later one finds it full. The
// expected drops follow from that rule alone, independent of when within
// the window each record is made. The model applies the same rule and
// checks every written record and counter besides.
void held_window(const char *name, int hold, const std::vector<FramePtr> &frames, int mode,
                 int tiles) {
  drain(400000);
  wait(200);
  Counts before = counts();
  identity(before, name);
  check(before.inflight == 0, "%s: %u records in flight before the hold", name, before.inflight);

  // The hook outlives the window, so it keeps its own state.
  struct Seen {
    bool open = true;
    std::set<RecordKey> keys;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen](const Record &r) {
    if (seen->open && r.okay)
      seen->keys.insert({r.w[1], (r.w[0] & 0xFF) == 1 ? (int)(r.w[0] >> 16 & 0x3F) : -1});
  });
  std::vector<RecordKey> made;
  std::vector<int> tags;

  write_hold = hold;
  StreamOpts gap;
  gap.after = 40;
  for (const auto &f : frames) tags.push_back(send_frame(f, gap));
  wait_stream();
  wait(build.latency + 800);

  // Records in making order: tile records in tile order, then the frame
  // record, frame by frame. Modes 0 and 1 make only the frame record, and
  // mode 0 only for a triggering frame (every frame hits here).
  for (int tag : tags) {
    uint32_t number = frame_number(tag);
    if (mode == 2)
      for (int t = 0; t < tiles; t++) made.push_back({number, t});
    made.push_back({number, -1});
  }
  int expect_drop = (int)made.size() > kBuffer ? (int)made.size() - kBuffer : 0;

  Counts held = counts();
  check(held.made - before.made == made.size(), "%s: %u records made under the hold, expected %zu",
        name, held.made - before.made, made.size());
  check(held.overflow - before.overflow == (uint32_t)expect_drop,
        "%s: %u records dropped as overflow under the hold, expected %d", name,
        held.overflow - before.overflow, expect_drop);
  size_t buffered = made.size() < (size_t)kBuffer ? made.size() : (size_t)kBuffer;
  check(held.inflight == buffered, "%s: REC_INFLIGHT %u under the hold, expected %zu", name,
        held.inflight, buffered);
  check(held.written == before.written, "%s: %u records written while the channel was held", name,
        held.written - before.written);
  identity(held, name);

  write_hold = 0;
  drain(400000);
  wait(200);
  seen->open = false;
  const std::set<RecordKey> &written = seen->keys;
  Counts after = counts();
  identity(after, name);
  check(after.overflow - before.overflow == (uint32_t)expect_drop,
        "%s: overflow count rose by %u in all, expected %d", name, after.overflow - before.overflow,
        expect_drop);
  check(after.written - before.written + after.overflow - before.overflow == made.size(),
        "%s: %u written and %u dropped of %zu records made", name, after.written - before.written,
        after.overflow - before.overflow, made.size());

  // The first nine in making order are the ones written, the rest dropped.
  std::set<RecordKey> expect(made.begin(), made.begin() + (made.size() - (size_t)expect_drop));
  check(written == expect, "%s: %zu records written from the window, expected the first %zu", name,
        written.size(), expect.size());
  for (const auto &k : made) {
    bool kept = expect.count(k) != 0;
    if (kept != (written.count(k) != 0))
      info("%s: frame %u %s %d %s", name, k.first, k.second < 0 ? "frame record" : "tile",
           k.second, kept ? "missing" : "written although it should have been dropped");
  }
  info("%s: %zu records made, %zu written, %d dropped as overflow", name, made.size(),
       written.size(), expect_drop);
}

// HOLD RELEASED IN MID-FRAME
// Mode 2 frames at the case's geometry, streamed with no idle cycle inside a
// frame, so a band's records are made a band apart. Holds are engaged and
// released at a band end plus L plus a margin, after the block and the model
// have both made that band's records and long before the next band's, so the
// expected drops do not depend on when inside a band a record is made.
struct Point {
  int frame;  // frame of the window
  int band;   // band whose last beat starts the delay, tiles_y for the frame end
};

void release_window(const char *name, int hold, const std::vector<FramePtr> &frames, Point engage,
                    Point release, int tiles_x, int tiles_y, int tile) {
  drain(400000);
  wait(200);
  Counts before = counts();
  identity(before, name);

  struct Seen {
    bool open = true;
    std::set<RecordKey> keys;
  };
  auto seen = std::make_shared<Seen>();
  on_record([seen](const Record &r) {
    if (seen->open && r.okay)
      seen->keys.insert({r.w[1], (r.w[0] & 0xFF) == 1 ? (int)(r.w[0] >> 16 & 0x3F) : -1});
  });

  const uint64_t frame_beats = (uint64_t)frames[0]->w / 4 * (uint64_t)frames[0]->h;
  const uint64_t band_beats = (uint64_t)frames[0]->w / 4 * (uint64_t)tile;
  const uint64_t margin = build.latency + 600;
  auto beat_of = [&](Point p) {
    uint64_t in_frame = p.band >= tiles_y ? frame_beats : band_beats * (uint64_t)(p.band + 1);
    return frame_beats * (uint64_t)p.frame + in_frame;
  };
  auto phase_of = [&](int frame, int band) {
    // 0 made before the hold, 1 under it, 2 after the release
    auto at_or_before = [&](Point p) { return frame < p.frame || (frame == p.frame && band <= p.band); };
    if (engage.frame >= 0 && at_or_before(engage)) return 0;
    return at_or_before(release) ? 1 : 2;
  };

  uint64_t beats0 = beats_transferred();
  StreamOpts gap;
  gap.after = 40;
  std::vector<int> tags;
  if (engage.frame < 0) write_hold = hold;
  for (const auto &f : frames) tags.push_back(send_frame(f, gap));

  if (engage.frame >= 0) {
    uint64_t at = beats0 + beat_of(engage);
    wait_for([at] { return beats_transferred() >= at; }, 4000000, "the band that engages the hold");
    wait(margin);
    Counts open = counts();
    check(open.inflight == 0, "%s: %u records in flight when the hold is engaged", name, open.inflight);
    write_hold = hold;
  }
  uint64_t at = beats0 + beat_of(release);
  wait_for([at] { return beats_transferred() >= at; }, 4000000, "the band that releases the hold");
  wait(margin);
  Counts held = counts();
  identity(held, name);
  rd(HBD_REG_CNT_REC_MADE);
  rd(HBD_REG_CNT_REC_OVERFLOW);
  rd(HBD_REG_REC_INFLIGHT);
  write_hold = 0;

  // Expected outcome in making order: tile records band by band, then the
  // frame record. Records under the hold fill the buffer, later ones drop.
  std::vector<RecordKey> made;
  std::set<RecordKey> expect;
  int under = 0, dropped = 0, before_release = 0;
  for (size_t j = 0; j < tags.size(); j++) {
    uint32_t number = frame_number(tags[j]);
    for (int band = 0; band <= tiles_y; band++) {
      int count = band < tiles_y ? tiles_x : 1;
      int phase = phase_of((int)j, band);
      for (int i = 0; i < count; i++) {
        RecordKey k{number, band < tiles_y ? band * tiles_x + i : -1};
        made.push_back(k);
        if (phase < 2) before_release++;
        if (phase == 1 && under++ >= kBuffer) {
          dropped++;
          continue;
        }
        expect.insert(k);
      }
    }
  }
  check(held.made - before.made == (uint32_t)before_release,
        "%s: %u records made before the release, expected %d", name, held.made - before.made,
        before_release);
  check(held.overflow - before.overflow == (uint32_t)dropped,
        "%s: %u records dropped before the release, expected %d", name,
        held.overflow - before.overflow, dropped);
  int buffered = under < kBuffer ? under : kBuffer;
  check(held.inflight == (uint32_t)buffered, "%s: REC_INFLIGHT %u at the release, expected %d", name,
        held.inflight, buffered);

  wait_stream();
  wait(build.latency + 800);
  drain(400000);
  wait(200);
  seen->open = false;
  Counts after = counts();
  identity(after, name);
  rd(HBD_REG_CNT_REC_MADE);
  rd(HBD_REG_CNT_REC_WRITTEN);
  rd(HBD_REG_CNT_REC_OVERFLOW);
  rd(HBD_REG_RING_WR);
  check(after.made - before.made == made.size(), "%s: %u records made in all, expected %zu", name,
        after.made - before.made, made.size());
  check(after.overflow - before.overflow == (uint32_t)dropped,
        "%s: overflow count rose by %u in all, expected %d", name, after.overflow - before.overflow,
        dropped);
  check(after.written - before.written == expect.size(), "%s: %u records written, expected %zu", name,
        after.written - before.written, expect.size());
  check(seen->keys == expect, "%s: the records written are not the expected %zu", name, expect.size());
  for (const auto &k : made) {
    bool kept = expect.count(k) != 0;
    if (kept != (seen->keys.count(k) != 0))
      info("%s: frame %u %s %d %s", name, k.first, k.second < 0 ? "frame record" : "tile", k.second,
           kept ? "missing" : "written although it should have been dropped");
  }
  info("%s: %zu records made, %zu written, %d dropped as overflow", name, made.size(),
       seen->keys.size(), dropped);
}

}  // namespace

void hold_write(int channels) { write_hold = channels; }

// RELEASE IN MID-FRAME
// Three windows at the case's grid in mode 2: every channel held from before
// a frame and released between its third and last band, WREADY held across
// two frames and released inside the second, and BVALID held from the end of
// a frame's first band until between that frame's record and the next
// frame's first band.
void test_records_release() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  const int tiles_x = (int)c.set.at("tiles_x");
  const int tiles_y = (int)c.set.at("tiles_y");
  const int tile = 1 << c.set.at("tile_log2");
  rd(HBD_REG_BUILD1);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  ring_setup(kRing, kRingSlots);
  ring_reader(300);
  mem_put(kImage, e.image);
  wr(HBD_REG_MODEL_ADDR, kImage);
  wr(HBD_REG_MODEL_LEN, (uint32_t)e.image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
  onnx_register(e);

  Geometry grid{c.width, c.height, (int)c.set.at("tile_log2"), tiles_x, tiles_y};
  write_set(c, e, grid, 2, false);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  send_frame(c.frames[0], StreamOpts());
  wait_stream();
  wait(build.latency + 300);

  release_window("all channels, released before the last band", kHoldAw | kHoldW | kHoldB,
                 {c.frames[1]}, Point{-1, 0}, Point{0, tiles_y - 2}, tiles_x, tiles_y, tile);
  release_window("WREADY, released inside the second frame", kHoldW, {c.frames[2], c.frames[3]},
                 Point{-1, 0}, Point{1, tiles_y / 2 - 1}, tiles_x, tiles_y, tile);
  release_window("BVALID, engaged and released across a frame end", kHoldB,
                 {c.frames[4], c.frames[5]}, Point{0, 0}, Point{0, tiles_y}, tiles_x, tiles_y, tile);

  Counts before = counts();
  send_frame(c.frames[6], StreamOpts());
  wait_stream();
  wait(build.latency + 300);
  drain(400000);
  ring_reader_stop();
  wait(400);
  Counts after = counts();
  identity(after, "after the windows");
  check(after.overflow == before.overflow, "%u records dropped with the write channel free",
        after.overflow - before.overflow);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  rd(HBD_REG_IRQ_STATUS);
  rd(HBD_REG_RING_WR);
  rd(HBD_REG_REC_INFLIGHT);
}

// RECORD BUFFER OVERFLOW
// One held window per record mode, each holding another write channel.
void test_records_hold() {
  const Case &c = load_case(case_name("main256"));
  const Ensemble &e = c.ens[0];
  rd(HBD_REG_BUILD1);
  wr(HBD_REG_IRQ_ENABLE, HBD_BIT(HBD_IRQ_W) - 1u);
  ring_setup(kRing, kRingSlots);
  ring_reader(300);
  mem_put(kImage, e.image);
  wr(HBD_REG_MODEL_ADDR, kImage);
  wr(HBD_REG_MODEL_LEN, (uint32_t)e.image.size());
  ctrl(HBD_CTRL_LOAD);
  wait_load();
  onnx_register(e);

  // Mode 0 with AWREADY held, mode 1 with WREADY held: twelve one-tile
  // frames that all trigger, so three frame records find the buffer full.
  Geometry small{128, 128, 6, 1, 1};
  std::vector<FramePtr> frames;
  int scenes = 0;
  for (const auto &k : c.frame_kind) scenes += k == "scene";
  for (int j = 0; j < 12; j++) frames.push_back(crop(c.frames[(size_t)(j % scenes)], 128));
  write_set(c, e, small, 0, true);
  wr(HBD_REG_CTRL, HBD_BIT(HBD_CTRL_APPLY) | HBD_BIT(HBD_CTRL_SWAP) | HBD_BIT(HBD_CTRL_HIST_CLR));
  held_window("mode 0, AWREADY held", kHoldAw, frames, 0, 1);

  write_set(c, e, small, 1, false);
  ctrl(HBD_CTRL_APPLY);
  held_window("mode 1, WREADY held", kHoldW, frames, 1, 1);

  // Mode 2 with BVALID held: one frame of 16 tiles makes 17 records, so the
  // last seven tile records and the frame record are dropped.
  Geometry grid{c.width, c.height, (int)c.set.at("tile_log2"), (int)c.set.at("tiles_x"),
                (int)c.set.at("tiles_y")};
  write_set(c, e, grid, 2, false);
  ctrl(HBD_CTRL_APPLY);
  held_window("mode 2, BVALID held", kHoldB, {c.frames[0]}, 2, grid.tiles_x * grid.tiles_y);

  // Normal traffic afterwards: nothing more is dropped.
  Counts before = counts();
  send_frame(c.frames[1], StreamOpts());
  wait_stream();
  wait(build.latency + 300);
  drain(400000);
  ring_reader_stop();
  wait(400);
  Counts after = counts();
  identity(after, "after the windows");
  check(after.overflow == before.overflow, "%u records dropped with the write channel free",
        after.overflow - before.overflow);
  for (uint32_t a = HBD_REG_CNT_ACCEPTED; a <= HBD_REG_CNT_DECIDED; a += 4) rd(a);
  rd(HBD_REG_IRQ_STATUS);
  rd(HBD_REG_RING_WR);
  rd(HBD_REG_REC_INFLIGHT);
  check(triggers_seen() == triggers_expected(), "trigger_o rose %llu times, the model expected %llu",
        (unsigned long long)triggers_seen(), (unsigned long long)triggers_expected());
}

}  // namespace tb_records
