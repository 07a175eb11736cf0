#include "tb_env.h"

#include <ucontext.h>

#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <random>
#include <set>
#include <sstream>
#include <unordered_map>

#include "svdpi.h"
#include "verilated.h"

namespace tb {

Build build;

namespace {

// STATE
hbd_ref_t *ref = nullptr;
std::mt19937_64 rng;
uint64_t edge = 0;
uint64_t budget = 10000000;
std::string test_name;
std::string cases_dir;
std::string out_path;
int passes = 0;
int fails = 0;
int fail_prints = 0;
bool finished = false;
bool verbose = false;
const int kFailPrintMax = 100;
const int kResetCycles = 8;
const int kResetIgnore = 4;  // edges the drivers stay idle after the last reset edge

std::map<std::string, std::pair<uint64_t, TestFn>> &registry() {
  static std::map<std::string, std::pair<uint64_t, TestFn>> tests;
  return tests;
}

// FIBERS
struct Fiber {
  std::string name;
  ucontext_t ctx;
  std::vector<char> stack;
  std::function<void()> body;
  std::function<bool()> wake;
  bool done = false;
};

const size_t kStackBytes = 1u << 20;
ucontext_t sched_ctx;
std::vector<std::unique_ptr<Fiber>> fibers;
Fiber *current = nullptr;
Fiber *main_fiber = nullptr;

void fiber_entry() {
  Fiber *f = current;
  f->body();
  f->done = true;
}

Fiber *make_fiber(const std::string &name, std::function<void()> body) {
  fibers.push_back(std::make_unique<Fiber>());
  Fiber *f = fibers.back().get();
  f->name = name;
  f->body = std::move(body);
  f->stack.resize(kStackBytes);
  f->wake = [] { return true; };
  getcontext(&f->ctx);
  f->ctx.uc_stack.ss_sp = f->stack.data();
  f->ctx.uc_stack.ss_size = f->stack.size();
  f->ctx.uc_link = &sched_ctx;
  makecontext(&f->ctx, fiber_entry, 0);
  return f;
}

void block(std::function<bool()> wake) {
  if (!current) {
    std::fprintf(stderr, "tb: blocking call outside a fiber\n");
    std::abort();
  }
  current->wake = std::move(wake);
  swapcontext(&current->ctx, &sched_ctx);
}

void run_fibers() {
  for (size_t i = 0; i < fibers.size(); i++) {
    Fiber *f = fibers[i].get();
    if (f->done || !f->wake()) continue;
    current = f;
    swapcontext(&sched_ctx, &f->ctx);
    current = nullptr;
  }
  if (main_fiber && main_fiber->done) finished = true;
}

// RESET
int rst_left = kResetCycles;     // cycles rst_n is still driven low
uint64_t hold_until = 0;         // drivers stay idle up to this edge
uint64_t stream_from = 0;        // the stream driver stays idle up to this edge
uint64_t apb_from = 0;           // the APB driver stays idle up to this edge
bool stream_early = false;       // the next release drives beats from its first edge
bool apb_early = false;          // the next release lets an access complete at edge r + 3
uint64_t released_at = 0;        // edge r of the last release
bool in_reset = true;

// APB
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  uint32_t pprot = 0;
  bool compare = true;
  bool sync = false;
  int sync_tag = -1;
  int sync_line = 0;
  int sync_beat = 0;
  int sync_offset = 0;
  bool armed = false;       // sync beat released
  uint64_t start_edge = 0;  // edge at which the access may begin
  bool started = false;
  bool done = false;
  bool aborted = false;
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t edge = 0;
};
using ApbPtr = std::shared_ptr<ApbOp>;

enum { APB_IDLE, APB_SETUP, APB_ACCESS };
std::deque<ApbPtr> apb_queue;
ApbPtr apb_cur;
int apb_state = APB_IDLE;
uint64_t apb_last_edge = 0;
bool pprot_random = false;
uint32_t pprot_idle = 0;
uint32_t pprot_values = 0;  // bit v: an access was driven with pprot v
uint64_t axis_release = 0;  // a held sync beat may be driven after this edge
ApbPtr sync_running;          // sync write started and not yet verified
uint64_t sync_beat_edge = 0;  // edge that transferred its beat

// PIXEL STREAM
enum { ITEM_FRAME, ITEM_BEATS, ITEM_IDLE };
struct AxisItem {
  int tag = 0;
  int kind = ITEM_FRAME;
  FramePtr frame;
  std::vector<Beat> beats;
  StreamOpts opt;
  int line = 0;
  int beat = 0;
  size_t index = 0;
  int gap = 0;
  bool ended = false;
  uint32_t frame_num = 0;
  uint64_t last_edge = 0;
};
using ItemPtr = std::shared_ptr<AxisItem>;
std::deque<ItemPtr> axis_queue;
std::map<int, ItemPtr> axis_items;
int next_tag = 1;
bool axis_valid = false;
Beat axis_beat;
ItemPtr axis_owner;
uint64_t beats_total = 0;
uint64_t tready_low = 0;

// MEMORY
struct Page {
  uint8_t data[4096];
};
std::unordered_map<uint32_t, std::unique_ptr<Page>> pages;
std::map<uint32_t, int> error_beats;  // beat address and its RRESP
std::vector<ReadBurst> burst_log;
std::vector<ErrorBeat> error_log;
int rd_beat = 0;   // place of the beat being answered in its burst
int rd_beats = 0;
BusConfig bus_cfg;

std::vector<uint8_t> w_cur;
std::deque<std::vector<uint8_t>> w_done;
struct Response {
  uint32_t addr;
  std::vector<uint8_t> bytes;
  int resp;
};
std::deque<Response> b_queue;
uint64_t write_bursts = 0;
std::map<uint64_t, int> write_faults;  // write burst number and its BRESP
int quirks = 0;
uint64_t rlast_early = 0;
uint64_t rlast_missing = 0;
uint64_t rid_driven = 0;
uint64_t bid_driven = 0;

// RECORDS AND RING
std::vector<RecordHook> record_hooks;
uint64_t records_total = 0;
uint32_t ring_base = 0;
uint32_t ring_size = 0;
uint32_t ring_rd_sw = 0;
uint32_t ring_wr_checked = 0;  // slot after the last record the scoreboard has taken
bool ring_on = false;
int ring_generation = 0;
uint64_t ring_read = 0;
std::map<uint32_t, std::vector<uint8_t>> ring_shadow;

// TRIGGERS
struct Window {
  uint64_t set;
  uint32_t width;
  bool bad;
  uint64_t first_bad;
};
std::deque<Window> windows;
uint64_t trig_expected = 0;
uint64_t trig_seen = 0;
bool trig_prev = false;
bool trig_stray = false;
bool irq_sampled = false;

// MEASUREMENT
struct Measured {
  std::vector<double> dbl;
  int tiles;
};
std::map<uint32_t, const Ensemble *> ensembles;
std::map<int, Measured> measure_by_tag;
std::map<uint32_t, Measured> measure_by_frame;
struct Disagreement {
  uint32_t frame;
  int tile, cls, cls_dbl, hit, hit_dbl;
  double dist;
};
uint64_t tiles_measured = 0;
uint64_t tiles_agree = 0;
std::vector<Disagreement> disagreements;
std::map<uint32_t, std::string> onnx_models;
FILE *tiles_file = nullptr;
std::map<uint32_t, FILE *> record_files;

void vreport(const char *tag, const char *fmt, va_list ap) {
  std::printf("[%llu] %s", (unsigned long long)edge, tag);
  std::vprintf(fmt, ap);
  std::printf("\n");
  std::fflush(stdout);
}

uint32_t word_of(const uint8_t *b) {
  return (uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24;
}

}  // namespace

hbd_ref_t *model() { return ref; }

std::string plusarg(const std::string &name) {
  std::string m = Verilated::commandArgsPlusMatch(name.c_str());
  if (m.size() <= name.size() + 1) return m.empty() ? "" : "1";
  return m.substr(name.size() + 1 + (m[name.size() + 1] == '=' ? 1 : 0));
}

// CHECKS AND REPORTS
void check(bool ok, const char *fmt, ...) {
  if (ok) {
    passes++;
    return;
  }
  fails++;
  if (fail_prints++ < kFailPrintMax) {
    va_list ap;
    va_start(ap, fmt);
    vreport("FAIL ", fmt, ap);
    va_end(ap);
  }
}

void info(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vreport("", fmt, ap);
  va_end(ap);
}

int failures() { return fails; }

// TIME AND FIBERS
uint64_t now() { return edge; }

void wait(uint64_t cycles) {
  uint64_t until = edge + cycles;
  block([until] { return edge >= until; });
}

bool wait_for(const std::function<bool()> &done, uint64_t timeout, const char *what) {
  uint64_t until = edge + timeout;
  if (done()) return true;
  block([&done, until] { return done() || edge >= until; });
  bool ok = done();
  check(ok, "timed out after %llu cycles waiting for %s", (unsigned long long)timeout, what);
  return ok;
}

// Waits until the model has every planted fault's first scrub find behind it.
void wait_scrub_settled() {
  uint64_t settled = hbd_ref_scrub_settled(ref);
  if (settled > edge) wait(settled - edge);
}

void spawn(const std::string &name, std::function<void()> body) { make_fiber(name, std::move(body)); }

void set_budget(uint64_t cycles) { budget = edge + cycles; }

const std::string &out_dir() { return out_path; }

uint64_t rand_u64() { return rng(); }

int rand_range(int lo, int hi) {
  if (hi <= lo) return lo;
  return lo + (int)(rng() % (uint64_t)(hi - lo + 1));
}

double rand_unit() { return (double)(rng() >> 11) * (1.0 / 9007199254740992.0); }

// APB
namespace {

ApbPtr apb_issue(ApbPtr op) {
  apb_queue.push_back(op);
  block([op] { return op->done; });
  return op;
}

void apb_complete(uint64_t n, uint32_t prdata, bool pslverr) {
  ApbPtr op = apb_cur;
  op->done = true;
  op->edge = n;
  op->rdata = prdata;
  op->slverr = pslverr;
  apb_last_edge = n;
  apb_cur.reset();
  apb_state = APB_IDLE;
  if (op->write) {
    int exp = hbd_ref_apb_write(ref, n, op->addr, op->data, op->strb);
    check(pslverr == (exp != 0), "APB write 0x%03x = 0x%08x: PSLVERR %d, expected %d", op->addr,
          op->data, pslverr, exp);
    uint32_t a = op->addr & 0xFFCu;
    if (!pslverr && a == HBD_REG_RING_BASE) {
      ring_base = op->data & 0xFFFFFF00u;
      ring_shadow.clear();
    }
    if (!pslverr && a == HBD_REG_RING_SIZE) {
      ring_size = op->data & 0xFFFFu;
      ring_shadow.clear();
    }
  } else if (op->compare) {
    uint32_t exp = 0, mask = 0;
    hbd_ref_advance(ref, n);
    int exp_err = hbd_ref_reg_expect(ref, op->addr, &exp, &mask);
    bool ok = ((prdata & mask) == (exp & mask)) && (pslverr == (exp_err != 0));
    check(ok, "APB read 0x%03x = 0x%08x err %d, expected 0x%08x err %d under mask 0x%08x",
          op->addr, prdata, pslverr, exp, exp_err, mask);
    uint32_t lo = 0, hi = 0;
    if (!pslverr && hbd_ref_reg_range(ref, op->addr, &lo, &hi))
      check(prdata >= lo && prdata <= hi, "APB read 0x%03x = %u, expected %u to %u", op->addr,
            prdata, lo, hi);
  }
}

void apb_abort() {
  if (apb_cur) {
    apb_cur->done = true;
    apb_cur->aborted = true;
    apb_cur.reset();
  }
  for (auto &op : apb_queue) {
    op->done = true;
    op->aborted = true;
  }
  apb_queue.clear();
  apb_state = APB_IDLE;
}

bool axis_at(int tag, int line, int beat);

void apb_drive(uint64_t n, svBit *psel, svBit *penable, svBit *pwrite, int *paddr, int *pwdata,
               int *pstrb) {
  if (apb_state == APB_IDLE && !apb_queue.empty() && n >= apb_from) {
    ApbPtr op = apb_queue.front();
    bool go = true;
    // Past one edge after the beat, the beat goes at once and the access
    // start waits for it.
    if (op->sync && !op->armed && axis_at(op->sync_tag, op->sync_line, op->sync_beat)) {
      int lead = op->sync_offset > 1 ? op->sync_offset - 1 : 0;
      axis_release = n + 1 - (uint64_t)(op->sync_offset - lead);
      op->armed = true;
      op->start_edge = n + (uint64_t)lead;
      check(!sync_running || !sync_running->done || sync_running->aborted,
            "write to 0x%03x landed but its beat was never transferred", sync_running ? sync_running->addr : 0);
      sync_running = op;
      sync_beat_edge = 0;
    }
    if (op->sync) go = op->armed && n >= op->start_edge;
    if (go) {
      apb_queue.pop_front();
      op->started = true;
      if (pprot_random) op->pprot = (uint32_t)rand_range(0, 7);
      pprot_values |= 1u << op->pprot;
      apb_cur = op;
      apb_state = APB_SETUP;
    }
  } else if (apb_state == APB_SETUP) {
    apb_state = APB_ACCESS;
  }
  *psel = apb_state != APB_IDLE;
  *penable = apb_state == APB_ACCESS;
  *pwrite = apb_cur ? apb_cur->write : 0;
  *paddr = apb_cur ? (int)apb_cur->addr : 0;
  *pwdata = apb_cur ? (int)apb_cur->data : 0;
  *pstrb = apb_cur && apb_cur->write ? (int)apb_cur->strb : 0;
}

}  // namespace

uint32_t rd(uint32_t addr) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  return apb_issue(op)->rdata;
}

uint32_t rd_raw(uint32_t addr) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->compare = false;
  return apb_issue(op)->rdata;
}

bool wr(uint32_t addr, uint32_t data, uint32_t strb) {
  auto op = std::make_shared<ApbOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  return !apb_issue(op)->slverr;
}

bool wr_at(uint32_t addr, uint32_t data, int tag, int line, int beat, int offset) {
  auto op = std::make_shared<ApbOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->sync = true;
  op->sync_tag = tag;
  op->sync_line = line;
  op->sync_beat = beat;
  op->sync_offset = offset;
  return !apb_issue(op)->slverr;
}

void wr_async(uint32_t addr, uint32_t data) {
  auto op = std::make_shared<ApbOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  apb_queue.push_back(op);
}

void ctrl(int bit) { wr(HBD_REG_CTRL, HBD_BIT(bit)); }

void apb_pprot_random(bool on) {
  pprot_random = on;
  pprot_idle = 0;
}

uint32_t apb_pprot_values() { return pprot_values; }

uint64_t last_access_edge() { return apb_last_edge; }

// PIXEL STREAM
namespace {

int item_lines(const AxisItem &it) { return it.opt.lines >= 0 ? it.opt.lines : it.frame->h; }

int item_line_beats(const AxisItem &it, int y) {
  if (y == it.opt.short_line) return it.opt.short_beat + 1;
  if (y == it.opt.long_line) return it.frame->w / 4 + it.opt.long_extra;
  return it.frame->w / 4;
}

bool item_peek(const AxisItem &it, Beat &b) {
  if (it.kind == ITEM_BEATS) {
    if (it.index >= it.beats.size()) return false;
    b = it.beats[it.index];
    return true;
  }
  if (it.kind != ITEM_FRAME || it.line >= item_lines(it)) return false;
  const Frame &f = *it.frame;
  b.data = 0;
  if (it.beat < f.w / 4)
    for (int k = 0; k < 4; k++)
      b.data |= (uint64_t)f.pix[(size_t)it.line * (size_t)f.w + 4u * (size_t)it.beat + (size_t)k]
                << (16 * k);
  b.user = it.line == 0 && it.beat == 0;
  b.last = it.beat == item_line_beats(it, it.line) - 1;
  return true;
}

void item_advance(AxisItem &it) {
  if (it.kind == ITEM_BEATS) {
    it.index++;
    return;
  }
  if (++it.beat == item_line_beats(it, it.line)) {
    it.beat = 0;
    if (++it.line < item_lines(it)) it.gap += it.opt.line_gap;
  }
}

bool axis_at(int tag, int line, int beat) {
  if (axis_valid || axis_queue.empty()) return false;
  const AxisItem &it = *axis_queue.front();
  if (it.tag != tag || it.ended) return false;
  if (it.kind == ITEM_BEATS) return (int)it.index == beat;
  return it.line == line && it.beat == beat;
}

bool axis_sync_hold(const AxisItem &it, uint64_t n) {
  ApbPtr op;
  if (apb_cur && apb_cur->sync) op = apb_cur;
  if (!op && !apb_queue.empty() && apb_queue.front()->sync) op = apb_queue.front();
  // A write meant to land two or more edges before its beat completes
  // first, and still holds the beat.
  if (!op && sync_running && sync_running->armed && !sync_beat_edge) op = sync_running;
  if (!op || op->sync_tag != it.tag) return false;
  bool at = it.kind == ITEM_BEATS ? (int)it.index == op->sync_beat
                                  : it.line == op->sync_line && it.beat == op->sync_beat;
  if (!at) return false;
  return !op->armed || n < axis_release;
}

void axis_drive(uint64_t n, svBit *tvalid, long long *tdata, svBit *tuser, svBit *tlast) {
  while (!axis_valid && n >= stream_from && !axis_queue.empty()) {
    ItemPtr it = axis_queue.front();
    if (it->gap > 0) {
      it->gap--;
      break;
    }
    Beat b;
    if (it->ended || !item_peek(*it, b)) {
      if (!it->ended) {
        it->ended = true;
        it->gap = it->opt.after;
        continue;
      }
      axis_queue.pop_front();
      continue;
    }
    if (axis_sync_hold(*it, n)) break;
    bool released = sync_running && !sync_running->done && sync_running->sync_tag == it->tag;
    if (!released && it->opt.p_idle > 0.0 && rand_unit() < it->opt.p_idle) break;
    axis_valid = true;
    axis_beat = b;
    axis_owner = it;
  }
  *tvalid = axis_valid;
  *tdata = (long long)axis_beat.data;
  *tuser = axis_valid && axis_beat.user;
  *tlast = axis_valid && axis_beat.last;
}

void axis_sample(uint64_t n, bool tready) {
  if (!in_reset && !tready) tready_low++;
  if (!axis_valid || !tready) return;
  hbd_ref_beat(ref, n, axis_beat.data, axis_beat.user, axis_beat.last);
  beats_total++;
  AxisItem &it = *axis_owner;
  const ApbPtr &sync = sync_running;
  if (sync && sync->sync_tag == it.tag && !sync_beat_edge &&
      (it.kind == ITEM_BEATS ? (int)it.index == sync->sync_beat
                             : it.line == sync->sync_line && it.beat == sync->sync_beat))
    sync_beat_edge = n;
  if (axis_beat.user) {
    uint32_t v = 0, m = 0;
    hbd_ref_reg_expect(ref, HBD_REG_FRAME_NUM, &v, &m);
    if (it.frame_num == 0 && verbose) info("frame %u starts", v);
    it.frame_num = v;
    auto p = measure_by_tag.find(it.tag);
    if (p != measure_by_tag.end()) {
      measure_by_frame[v] = p->second;
      measure_by_tag.erase(p);
    }
  }
  it.last_edge = n;
  item_advance(it);
  if (verbose && it.kind == ITEM_FRAME && it.line == item_lines(it) && it.beat == 0)
    info("frame %u last beat", it.frame_num);
  axis_valid = false;
  axis_owner.reset();
}

// A write meant to meet a beat must land exactly its offset of edges after it.
void sync_verify() {
  if (!sync_running || !sync_running->done || !sync_beat_edge) return;
  const ApbOp &op = *sync_running;
  if (!op.aborted)
    check((int64_t)op.edge - (int64_t)sync_beat_edge == op.sync_offset,
          "write to 0x%03x meant for %d edges after beat %d of line %d landed at edge %llu, beat at %llu",
          op.addr, op.sync_offset, op.sync_beat, op.sync_line, (unsigned long long)op.edge,
          (unsigned long long)sync_beat_edge);
  sync_running.reset();
}

void axis_abort() {
  axis_queue.clear();
  axis_valid = false;
  axis_owner.reset();
}

int axis_push(ItemPtr it) {
  it->tag = next_tag++;
  axis_items[it->tag] = it;
  axis_queue.push_back(it);
  return it->tag;
}

}  // namespace

int send_frame(FramePtr f, const StreamOpts &o) {
  auto it = std::make_shared<AxisItem>();
  it->kind = ITEM_FRAME;
  it->frame = std::move(f);
  it->opt = o;
  return axis_push(it);
}

int send_beats(const std::vector<Beat> &beats, const StreamOpts &o) {
  auto it = std::make_shared<AxisItem>();
  it->kind = ITEM_BEATS;
  it->beats = beats;
  it->opt = o;
  return axis_push(it);
}

void send_idle(int cycles) {
  auto it = std::make_shared<AxisItem>();
  it->kind = ITEM_IDLE;
  it->opt.after = cycles;
  axis_push(it);
}

bool stream_idle() { return axis_queue.empty() && !axis_valid; }

void wait_stream(uint64_t timeout) { wait_for([] { return stream_idle(); }, timeout, "the pixel stream"); }

uint32_t frame_number(int tag) {
  auto p = axis_items.find(tag);
  return p == axis_items.end() ? 0 : p->second->frame_num;
}

uint64_t last_beat_edge(int tag) {
  auto p = axis_items.find(tag);
  return p == axis_items.end() ? 0 : p->second->last_edge;
}

uint64_t beats_transferred() { return beats_total; }
uint64_t tready_low_cycles() { return tready_low; }

// RESET
void reset(int cycles, const std::vector<Beat> &release_beats, bool early_apb) {
  rst_left = cycles;
  block([] { return in_reset; });
  if (!release_beats.empty()) {
    send_beats(release_beats, StreamOpts());
    stream_early = true;
  }
  apb_early = early_apb;
  block([] { return rst_left == 0 && edge >= apb_from; });
}

uint64_t release_edge() { return released_at; }

// MEMORY AND BUS
namespace {

uint8_t *mem_byte(uint32_t addr) {
  auto &p = pages[addr >> 12];
  if (!p) {
    p = std::make_unique<Page>();
    std::memset(p->data, 0, sizeof(p->data));
  }
  return &p->data[addr & 0xFFFu];
}

}  // namespace

void bus(const BusConfig &c) { bus_cfg = c; }

void mem_put(uint32_t addr, const std::vector<uint8_t> &bytes) {
  for (size_t i = 0; i < bytes.size(); i++) *mem_byte(addr + (uint32_t)i) = bytes[i];
  hbd_ref_mem_write(ref, addr, bytes.data(), (uint32_t)bytes.size());
}

void mem_get(uint32_t addr, uint8_t *out, size_t len) {
  for (size_t i = 0; i < len; i++) out[i] = *mem_byte(addr + (uint32_t)i);
}

void mem_error(uint32_t addr, uint32_t len, bool on) { mem_error_resp(addr, len, on ? 2 : 0); }

void mem_error_resp(uint32_t addr, uint32_t len, int resp) {
  for (uint64_t a = addr & ~15u; a < (uint64_t)addr + len; a += 16) {
    if (resp)
      error_beats[(uint32_t)a] = resp & 3;
    else
      error_beats.erase((uint32_t)a);
  }
  hbd_ref_mem_error(ref, addr, len, resp != 0);
}

void fail_write(uint64_t nth) { fail_write_resp(nth, 2); }
void fail_write_resp(uint64_t nth, int resp) { write_faults[nth] = resp & 3; }
void fail_write_clear() { write_faults.clear(); }

const std::vector<ReadBurst> &read_bursts() { return burst_log; }
const std::vector<ErrorBeat> &error_beats_served() { return error_log; }

void read_log_clear() {
  burst_log.clear();
  error_log.clear();
}
uint64_t writes_seen() { return write_bursts; }

// The plusarg turns off the read checker's rlast check for the rest of the run.
void axi_quirks(int mask) {
  quirks = mask;
  if (mask & QUIRK_RLAST) {
    const char *arg[] = {"+rlast_free"};
    Verilated::commandArgsAdd(1, arg);
  }
}

uint64_t rlast_early_beats() { return rlast_early; }
uint64_t rlast_missing_beats() { return rlast_missing; }
uint64_t rid_values_driven() { return rid_driven; }
uint64_t bid_values_driven() { return bid_driven; }

// RECORDS AND RING
namespace {

// The model makes a band's tile records when the band's last tlast passes,
// while the block may write a tile whose segment ends early in that line
// before it. Such a record waits here until the model has made it.
struct Written {
  Response r;
  uint64_t edge;
};
std::deque<Written> deferred;
const uint64_t kDeferMax = 20000;

void record_check(const Written &d) {
  const Response &r = d.r;
  Record rec;
  for (int i = 0; i < 64; i++) rec.w[i] = word_of(&r.bytes[4 * i]);
  rec.slot = ring_size ? (r.addr - ring_base) / 256u : 0;
  rec.okay = r.resp == 0;
  rec.edge = d.edge;
  check(r.addr >= ring_base && (!ring_size || rec.slot < ring_size),
        "record written at 0x%08x outside the ring at 0x%08x of %u slots", r.addr, ring_base,
        ring_size);

  uint8_t exp[256], mask[256];
  char msg[200];
  int rc = hbd_ref_rec_write(ref, rec.okay, rec.slot, r.bytes.data(), exp, mask, msg, sizeof(msg));
  records_total++;
  if (rc != 1) {
    check(false, "record %llu written at edge %llu (type %u, frame %u, tile %u, slot %u): %s",
          (unsigned long long)records_total, (unsigned long long)d.edge, rec.w[0] & 0xFF,
          rec.w[1], (rec.w[0] >> 16) & 0x3F, rec.slot, msg);
    int shown = 0;
    for (int i = 0; i < 64 && rc == 0 && shown < 8; i++) {
      uint32_t e = word_of(&exp[4 * i]), m = word_of(&mask[4 * i]);
      if (((rec.w[i] ^ e) & m) != 0) {
        info("  word %2d: got 0x%08x expected 0x%08x mask 0x%08x", i, rec.w[i], e, m);
        shown++;
      }
    }
  } else {
    check(true, "record");
  }
  if (verbose)
    info("record type %u frame %u tile %u flags 0x%02x slot %u resp %d, written at edge %llu",
         rec.w[0] & 0xFF, rec.w[1], (rec.w[0] >> 16) & 0x3F, (rec.w[0] >> 8) & 0xFF, rec.slot,
         r.resp, (unsigned long long)d.edge);
  if (rec.okay && ring_size) ring_wr_checked = (rec.slot + 1) % ring_size;
  for (auto &h : record_hooks) h(rec);
}

void records_due(uint64_t n) {
  while (!deferred.empty()) {
    hbd_ref_advance(ref, n);
    if (hbd_ref_rec_pending(ref) > 0) {
      record_check(deferred.front());
      deferred.pop_front();
    } else if (n - deferred.front().edge > kDeferMax) {
      const Written &d = deferred.front();
      check(false, "record written at edge %llu (type %u, frame %u, tile %u) that the model never made",
            (unsigned long long)d.edge, d.r.bytes[0],
            word_of(&d.r.bytes[4]), d.r.bytes[2] & 0x3Fu);
      deferred.pop_front();
    } else {
      break;
    }
  }
}

void record_response(uint64_t n, int bresp) {
  if (b_queue.empty()) {
    check(false, "write response with no complete burst in the memory model");
    return;
  }
  Response r = std::move(b_queue.front());
  b_queue.pop_front();
  check(bresp == r.resp, "BRESP %d, memory model sent %d", bresp, r.resp);
  if (r.resp == 0 && ring_size) ring_shadow[(r.addr - ring_base) / 256u] = r.bytes;
  deferred.push_back({std::move(r), n});
  records_due(n);
}

void measure_record(const Record &rec) {
  if (!rec.okay || (rec.w[0] & 0xFF) != 1) return;
  uint32_t flags = (rec.w[0] >> 8) & 0xFF;
  if (flags & 0x83) return;  // injected, invalid or no model
  auto p = measure_by_frame.find(rec.w[1]);
  if (p == measure_by_frame.end()) return;
  const Measured &m = p->second;
  int tile = (int)((rec.w[0] >> 16) & 0x3F);
  auto q = ensembles.find(rec.w[4]);
  if (tile >= m.tiles || q == ensembles.end()) return;
  const Ensemble *e = q->second;
  int32_t feat[32];
  for (int i = 0; i < 32; i++) feat[i] = (int32_t)rec.w[16 + i];
  const double *dbl = &m.dbl[(size_t)tile * 32];
  int64_t sd[4];
  int64_t margin = 0;
  hbd_ref_ens_score_dbl(&e->ens, dbl, sd, nullptr);
  int cls_dbl = hbd_ref_tile_winner(sd, e->thr, e->classes, &margin);
  int hit_dbl = margin >= 0;
  int cls = (int)((rec.w[0] >> 24) & 3);
  int hit = (flags >> 2) & 1;
  double dist = hbd_ref_ens_diverge(&e->ens, feat, dbl);
  tiles_measured++;
  if (cls == cls_dbl && hit == hit_dbl)
    tiles_agree++;
  else
    disagreements.push_back({rec.w[1], tile, cls, cls_dbl, hit, hit_dbl, dist});
  if (tiles_file) {
    uint32_t head[5] = {e->model_id, rec.w[1], (uint32_t)tile, (uint32_t)cls, (uint32_t)hit};
    std::fwrite(head, sizeof(head), 1, tiles_file);
    std::fwrite(feat, sizeof(feat), 1, tiles_file);
    std::fwrite(dbl, sizeof(double), 32, tiles_file);
    std::fwrite(&dist, sizeof(dist), 1, tiles_file);
  }
}

void dump_record(const Record &rec) {
  if (!rec.okay) return;
  uint32_t id = rec.w[4];
  if (!onnx_models.count(id)) return;
  FILE *&f = record_files[id];
  if (!f) {
    char name[64];
    std::snprintf(name, sizeof(name), "/records_%u.bin", id);
    f = std::fopen((out_path + name).c_str(), "wb");
  }
  if (f) std::fwrite(rec.w, sizeof(rec.w), 1, f);
}

}  // namespace

void on_record(RecordHook hook) { record_hooks.push_back(std::move(hook)); }
uint64_t records_checked() { return records_total; }

void ring_setup(uint32_t base, uint32_t slots) {
  wr(HBD_REG_RING_BASE, base);
  wr(HBD_REG_RING_SIZE, slots);
  ring_rd_sw = 0;
  ring_wr_checked = 0;
}

void ring_reader(uint64_t period) {
  ring_on = true;
  int generation = ++ring_generation;
  spawn("ring reader", [period, generation] {
    auto live = [generation] { return ring_on && generation == ring_generation && ring_size; };
    while (live()) {
      wait(period);
      if (!live()) break;
      uint32_t wrp = rd_raw(HBD_REG_RING_WR) & 0xFFFFu;
      if (!live()) break;
      // Slots whose record the scoreboard has not taken yet wait for the next
      // pass, so the model never sees a slot freed before it was written.
      bool moved = false;
      while (ring_rd_sw != wrp && ring_rd_sw != ring_wr_checked && wrp < ring_size) {
        uint8_t got[256];
        mem_get(ring_base + 256u * ring_rd_sw, got, sizeof(got));
        auto s = ring_shadow.find(ring_rd_sw);
        check(s != ring_shadow.end() && std::memcmp(s->second.data(), got, 256) == 0,
              "ring slot %u does not hold the record last written there with OKAY", ring_rd_sw);
        ring_shadow.erase(ring_rd_sw);
        ring_rd_sw = (ring_rd_sw + 1) % ring_size;
        ring_read++;
        moved = true;
      }
      if (moved && live()) wr(HBD_REG_RING_RD, ring_rd_sw);
    }
  });
}

void ring_reader_stop() { ring_on = false; }
uint64_t ring_records_read() { return ring_read; }

void drain(uint64_t timeout) {
  wait_for(
      [] {
        hbd_ref_advance(ref, edge);
        return hbd_ref_rec_pending(ref) == 0 && deferred.empty() && b_queue.empty() && w_cur.empty() &&
               w_done.empty();
      },
      timeout, "every expected record to be written");
}

// TRIGGERS
bool irq_level() { return irq_sampled; }
uint64_t triggers_expected() { return trig_expected; }
uint64_t triggers_seen() { return trig_seen; }

namespace {

void trigger_sample(uint64_t n, bool trig) {
  uint64_t set;
  uint32_t width;
  while (hbd_ref_pop_trigger(ref, &set, &width)) {
    windows.push_back({set, width, false, 0});
    trig_expected++;
  }
  if (trig && !trig_prev) trig_seen++;

  bool expected = false;
  for (auto &w : windows) {
    if (n >= w.set + 1 && n <= w.set + w.width) {
      expected = true;
      if (!trig && !w.bad) {
        w.bad = true;
        w.first_bad = n;
      }
    }
  }
  if (trig && !expected) {
    if (!trig_stray) {
      const Window *near = windows.empty() ? nullptr : &windows.front();
      check(false, "trigger_o high at edge %llu with no trigger expected (next expected from edge %lld)",
            (unsigned long long)n, near ? (long long)(near->set + 1) : -1LL);
    }
    trig_stray = true;
  } else {
    trig_stray = false;
  }
  while (!windows.empty() && n > windows.front().set + windows.front().width) {
    const Window &w = windows.front();
    check(!w.bad, "trigger expected high at edges %llu to %llu, low at edge %llu",
          (unsigned long long)(w.set + 1), (unsigned long long)(w.set + w.width),
          (unsigned long long)w.first_bad);
    windows.pop_front();
  }
  trig_prev = trig;
}

}  // namespace

// CASES
namespace {

std::map<std::string, std::unique_ptr<Case>> case_store;

std::vector<uint8_t> read_file(const std::string &path) {
  std::ifstream f(path, std::ios::binary);
  if (!f) return {};
  return std::vector<uint8_t>(std::istreambuf_iterator<char>(f), std::istreambuf_iterator<char>());
}

}  // namespace

bool have_case(const std::string &name) {
  std::ifstream f(cases_dir + "/" + name + "/case.txt");
  return (bool)f;
}

const Case &load_case(const std::string &name) {
  auto p = case_store.find(name);
  if (p != case_store.end()) return *p->second;
  auto c = std::make_unique<Case>();
  c->name = name;
  c->dir = cases_dir + "/" + name;
  std::ifstream f(c->dir + "/case.txt");
  if (!f) {
    check(false, "case %s: no manifest in %s", name.c_str(), c->dir.c_str());
    finished = true;
    block([] { return false; });
  }
  std::string line;
  while (std::getline(f, line)) {
    std::istringstream s(line);
    std::string key;
    s >> key;
    if (key == "width") {
      s >> c->width;
    } else if (key == "height") {
      s >> c->height;
    } else if (key == "pixel_w") {
      s >> c->pixel_w;
    } else if (key == "set") {
      std::string k;
      long v;
      s >> k >> v;
      c->set[k] = v;
    } else if (key == "frame") {
      std::string file, kind;
      s >> file >> kind;
      auto fr = std::make_shared<Frame>();
      fr->w = c->width;
      fr->h = c->height;
      auto bytes = read_file(c->dir + "/" + file);
      check(bytes.size() == (size_t)c->width * (size_t)c->height * 2, "case %s: frame file %s",
            name.c_str(), file.c_str());
      fr->pix.resize((size_t)c->width * (size_t)c->height);
      for (size_t i = 0; i < fr->pix.size() && 2 * i + 1 < bytes.size(); i++)
        fr->pix[i] = (uint16_t)(bytes[2 * i] | bytes[2 * i + 1] << 8);
      c->frames.push_back(fr);
      c->frame_kind.push_back(kind);
    } else if (key == "ensemble") {
      Ensemble e;
      std::string image;
      s >> image >> e.npz >> e.model_id >> e.classes >> e.thr[0] >> e.thr[1] >> e.thr[2] >>
          e.thr[3];
      e.image = read_file(c->dir + "/" + image);
      e.npz = c->dir + "/" + e.npz;
      int rc = hbd_ref_ens_from_image(&e.ens, e.image.data(), e.image.size(), build.trees,
                                      build.depth);
      check(rc == 0, "case %s: ensemble image %s refused by the model", name.c_str(),
            image.c_str());

      // real thresholds for the double-precision ensemble, when the case has them
      std::string splits;
      if (rc == 0 && s >> splits) {
        auto bytes = read_file(c->dir + "/" + splits);
        std::vector<double> split(bytes.size() / sizeof(double));
        if (!split.empty()) std::memcpy(split.data(), bytes.data(), split.size() * sizeof(double));
        check(bytes.size() % sizeof(double) == 0 &&
                  hbd_ref_ens_set_splits(&e.ens, split.data(), split.size()) == 0,
              "case %s: thresholds %s do not fit the image", name.c_str(), splits.c_str());
      }
      c->ens.push_back(e);
    } else if (key == "broken") {
      std::string kind, file;
      int cause;
      s >> kind >> file >> cause;
      c->broken[kind] = {read_file(c->dir + "/" + file), cause};
    } else if (key == "inject") {
      std::string file;
      s >> file >> c->inj_frames >> c->inj_tiles;
      c->inject = read_file(c->dir + "/" + file);
    }
  }
  Case &ref_case = *c;
  case_store[name] = std::move(c);
  return ref_case;
}

// MEASUREMENT
void onnx_register(const Ensemble &e) {
  onnx_models[e.model_id] = e.npz;
  ensembles[e.model_id] = &e;
}

void measure_frame(int tag, const std::vector<double> &dbl, int tiles) {
  measure_by_tag[tag] = {dbl, tiles};
  if (!tiles_file) tiles_file = std::fopen((out_path + "/tiles.bin").c_str(), "wb");
}

void report_figures(bool enforce) {
  hbd_ref_stats_t s;
  hbd_ref_get_stats(ref, &s);
  double share = s.features ? 100.0 * (double)s.rounded / (double)s.features : 0.0;
  info("FIGURE features compared %llu, correctly rounded %llu (%.4f %%), largest error %.4f LSB (slot %d)",
       (unsigned long long)s.features, (unsigned long long)s.rounded, share, s.max_err_lsb,
       s.max_err_slot);
  double agree = tiles_measured ? 100.0 * (double)tiles_agree / (double)tiles_measured : 0.0;
  info("FIGURE tile-frame decisions %llu, equal to the double-precision ensemble %llu (%.4f %%), %zu disagreements",
       (unsigned long long)tiles_measured, (unsigned long long)tiles_agree, agree,
       disagreements.size());
  double worst = 0.0;
  for (const auto &d : disagreements) {
    info("FIGURE disagreement frame %u tile %d: class %d/%d hit %d/%d, nearest feature-to-threshold distance %.6f LSB",
         d.frame, d.tile, d.cls, d.cls_dbl, d.hit, d.hit_dbl, d.dist);
    if (d.dist > worst) worst = d.dist;
  }
  check(s.features > 0, "no feature was measured");
  check(tiles_measured > 0, "no tile decision was measured");
  for (const auto &d : disagreements)
    check(d.dist <= 1.0, "disagreement at frame %u tile %d has no feature within 1 LSB of a threshold (%.6f)",
          d.frame, d.tile, d.dist);
  if (enforce) {
    check(share >= 99.9, "correctly rounded share %.4f %% below the 99.9 %% target", share);
    check(s.max_err_lsb <= 1.0, "largest feature error %.4f LSB above the 1 LSB target", s.max_err_lsb);
    check(agree >= 99.9, "decision agreement %.4f %% below the 99.9 %% target", agree);
  }
  if (tiles_file) std::fflush(tiles_file);
  FILE *jobs = std::fopen((out_path + "/onnx_jobs.txt").c_str(), "w");
  if (jobs) {
    for (const auto &m : onnx_models) std::fprintf(jobs, "%u %s\n", m.first, m.second.c_str());
    std::fprintf(jobs, "enforce %d\n", enforce ? 1 : 0);
    std::fclose(jobs);
  }
  for (auto &f : record_files)
    if (f.second) std::fflush(f.second);
}

// TESTS
void register_test(const std::string &name, uint64_t cycles, TestFn fn) {
  registry()[name] = {cycles, std::move(fn)};
}

}  // namespace tb

using namespace tb;

// DPI-C
extern "C" int tb_init(const char *test, const char *cases, const char *out, int seed, int pixel_w,
                       int tile_max, int lanes, int trees, int depth) {
  test_name = test;
  cases_dir = cases;
  verbose = plusarg("verbose") != "";
  out_path = out;
  rng.seed((uint64_t)seed * 0x9E3779B97F4A7C15ull + 12345u);
  build.pixel_w = pixel_w;
  build.tile_max = tile_max;
  build.lanes = lanes;
  build.trees = trees;
  build.depth = depth;
  ref = hbd_ref_new(pixel_w, tile_max, lanes, trees, depth);
  build.latency = hbd_ref_latency(ref);
  auto p = registry().find(test_name);
  if (p == registry().end()) {
    check(false, "no test named %s", test);
    return 1;
  }
  budget = p->second.first;
  TestFn fn = p->second.second;
  on_record(measure_record);
  on_record(dump_record);
  info("test %s, seed %d, build PIXEL_W %d TILE_MAX %d LANES %d TREES %d DEPTH %d, L %u", test,
       seed, pixel_w, tile_max, lanes, trees, depth, build.latency);
  main_fiber = make_fiber("main", [fn] {
    block([] { return edge >= hold_until && rst_left == 0; });
    fn();
  });
  return 0;
}

extern "C" int tb_cycle(long long edge_n, svBit tready, svBit pready, int prdata, svBit pslverr,
                        svBit bvalid, svBit bready, int bresp, svBit trigger, svBit irq,
                        svBit *rst_n, svBit *psel, svBit *penable, svBit *pwrite, int *paddr,
                        int *pwdata, int *pstrb, svBit *tvalid, long long *tdata, svBit *tuser,
                        svBit *tlast) {
  edge = (uint64_t)edge_n;
  irq_sampled = irq;

  // SAMPLES OF THIS EDGE, in the order the model wants them
  if (!in_reset) {
    if (apb_state == APB_ACCESS && pready) apb_complete(edge, (uint32_t)prdata, pslverr);
    axis_sample(edge, tready);
    sync_verify();
    if (bvalid && bready) record_response(edge, bresp);
    records_due(edge);
    trigger_sample(edge, trigger);
  }

  run_fibers();

  // RESET
  if (rst_left > 0) {
    if (!in_reset) {
      hbd_ref_reset(ref);
      apb_abort();
      axis_abort();
      sync_running.reset();
      trig_expected -= windows.size();  // pulses the reset cancels
      windows.clear();
      trig_prev = false;
      trig_stray = false;
      ring_on = false;
      ring_base = 0;
      ring_size = 0;
      ring_shadow.clear();
      w_cur.clear();
      w_done.clear();
      b_queue.clear();
      deferred.clear();
      write_bursts = 0;
      in_reset = true;
    }
    rst_left--;
    *rst_n = 0;
    if (rst_left == 0) {
      hold_until = edge + 1 + kResetIgnore;
      stream_from = stream_early ? edge + 1 : hold_until;
      apb_from = apb_early ? edge + 3 : hold_until;
      stream_early = false;
      apb_early = false;
    }
  } else {
    *rst_n = 1;
    if (in_reset) {
      released_at = edge + 1;
      hbd_ref_release(ref, released_at);
    }
    in_reset = false;
  }

  // DRIVE FOR THE NEXT CYCLE
  // The APB goes first, because a write meant to meet a beat releases it.
  if (in_reset || edge < apb_from) {
    *psel = 0;
    *penable = 0;
    *pwrite = 0;
    *paddr = 0;
    *pwdata = 0;
    *pstrb = 0;
  } else {
    apb_drive(edge, psel, penable, pwrite, paddr, pwdata, pstrb);
  }
  if (in_reset || edge < stream_from) {
    *tvalid = 0;
    *tdata = 0;
    *tuser = 0;
    *tlast = 0;
  } else {
    axis_drive(edge, tvalid, tdata, tuser, tlast);
  }
  return finished ? 1 : 0;
}

extern "C" long long tb_budget() { return (long long)budget; }

extern "C" int tb_watchdog(long long edge_n) {
  check(false, "watchdog: test %s did not finish within its budget of %lld cycles",
        test_name.c_str(), edge_n);
  return 0;
}

extern "C" int tb_final() {
  check(hbd_ref_warnings(ref) == 0, "the model found %d stimulus inconsistencies",
        hbd_ref_warnings(ref));
  for (auto &f : record_files)
    if (f.second) std::fclose(f.second);
  record_files.clear();
  if (tiles_file) std::fclose(tiles_file);
  tiles_file = nullptr;
  std::printf("%s: %d passed, %d failed\n", test_name.c_str(), passes, fails);
  std::fflush(stdout);
  return fails;
}

// MEMORY MODEL
extern "C" svBit tb_ready(int channel) {
  double p = channel == 0 ? bus_cfg.ar : channel == 1 ? bus_cfg.r : channel == 2 ? bus_cfg.aw : bus_cfg.w;
  if (p >= 1.0) return 1;
  return rand_unit() < p;
}

extern "C" int tb_apb_pprot() {
  if (apb_cur) return (int)apb_cur->pprot;
  if (pprot_random) pprot_idle = (uint32_t)rand_range(0, 7);
  return (int)pprot_idle;
}

// A wrong rlast on about half of the beats, and response IDs 1 to 15.
extern "C" svBit tb_rlast(svBit last) {
  if (!(quirks & QUIRK_RLAST) || rand_unit() < 0.5) return last;
  if (last)
    rlast_missing++;
  else
    rlast_early++;
  return !last;
}

extern "C" int tb_resp_id(int channel) {
  bool read = channel == 1;
  if (!(quirks & (read ? QUIRK_RID : QUIRK_BID))) return 0;
  (read ? rid_driven : bid_driven)++;
  return rand_range(1, 15);
}

extern "C" int tb_rd_latency() { return rand_range(bus_cfg.rd_lat_min, bus_cfg.rd_lat_max); }

extern "C" int tb_wr_latency() { return rand_range(bus_cfg.wr_lat_min, bus_cfg.wr_lat_max); }

extern "C" void tb_rd_burst(int addr, int len) { burst_log.push_back({(uint32_t)addr, len + 1}); }

extern "C" void tb_rd_position(int beat, int len) {
  rd_beat = beat;
  rd_beats = len + 1;
}

extern "C" int tb_mem_read(int addr, svBitVecVal *data) {
  uint32_t a = (uint32_t)addr & ~15u;
  for (int i = 0; i < 4; i++) data[i] = word_of(mem_byte(a + 4u * (uint32_t)i));
  auto e = error_beats.find(a);
  if (e == error_beats.end()) return 0;
  error_log.push_back({a, rd_beat, rd_beats, e->second});
  return e->second;
}

extern "C" void tb_mem_wbeat(const svBitVecVal *data, int strb, svBit last) {
  for (int i = 0; i < 16; i++) w_cur.push_back((uint8_t)(data[i / 4] >> (8 * (i % 4))));
  for (int i = 0; i < 16; i++) w_cur.push_back((uint8_t)((strb >> i) & 1));
  if (last) {
    w_done.push_back(std::move(w_cur));
    w_cur.clear();
  }
}

extern "C" int tb_mem_wburst(int addr) {
  if (w_done.empty()) {
    check(false, "write burst answered with no data in the memory model");
    return 0;
  }
  std::vector<uint8_t> raw = std::move(w_done.front());
  w_done.pop_front();
  write_bursts++;
  auto fault = write_faults.find(write_bursts);
  int resp = fault == write_faults.end() ? 0 : fault->second;
  Response r;
  r.addr = (uint32_t)addr;
  r.resp = resp;
  size_t beats = raw.size() / 32;
  for (size_t b = 0; b < beats; b++)
    for (int i = 0; i < 16; i++) {
      uint8_t v = raw[32 * b + (size_t)i];
      bool en = raw[32 * b + 16 + (size_t)i] != 0;
      r.bytes.push_back(v);
      if (resp == 0 && en) *mem_byte((uint32_t)addr + 16u * (uint32_t)b + (uint32_t)i) = v;
    }
  r.bytes.resize(256, 0);
  b_queue.push_back(std::move(r));
  return resp;
}

extern "C" void tb_wr_reset() {
  w_cur.clear();
  w_done.clear();
  b_queue.clear();
}
