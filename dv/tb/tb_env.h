#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "hbd_ref.h"
#include "hbd_regs.h"

namespace tb {

// BUILD UNDER TEST
struct Build {
  int pixel_w = 16;
  int tile_max = 512;
  int lanes = 16;
  int trees = 256;
  int depth = 6;
  uint32_t latency = 0;
};
extern Build build;
hbd_ref_t *model();
std::string plusarg(const std::string &name);  // value of +name=value, "1" for a bare +name

// CHECKS AND REPORTS
void check(bool ok, const char *fmt, ...) __attribute__((format(printf, 2, 3)));
void info(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
int failures();

// TIME AND FIBERS
uint64_t now();
void wait(uint64_t cycles);
bool wait_for(const std::function<bool()> &done, uint64_t timeout, const char *what);
void wait_scrub_settled();
void spawn(const std::string &name, std::function<void()> body);
void set_budget(uint64_t cycles);
const std::string &out_dir();
uint64_t rand_u64();
int rand_range(int lo, int hi);  // inclusive
double rand_unit();

// APB
uint32_t rd(uint32_t addr);                  // compared with the model
uint32_t rd_raw(uint32_t addr);              // not compared
bool wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
// A write whose access completes offset edges after the edge that transfers
// beat (line, beat) of stream item tag (negative offset: before it).
bool wr_at(uint32_t addr, uint32_t data, int tag, int line, int beat, int offset = 0);
void wr_async(uint32_t addr, uint32_t data);  // queued, not waited for
void ctrl(int bit);
uint64_t last_access_edge();
void apb_pprot_random(bool on);  // a random pprot on every access, else 0
uint32_t apb_pprot_values();     // bit v set once an access was driven with pprot v

// PIXEL STREAM
struct Frame {
  int w = 0;
  int h = 0;
  std::vector<uint16_t> pix;
};
using FramePtr = std::shared_ptr<const Frame>;

struct Beat {
  uint64_t data = 0;
  bool user = false;
  bool last = false;
};

struct StreamOpts {
  double p_idle = 0.0;   // chance of an idle cycle ahead of each beat
  int line_gap = 0;      // idle cycles after every line but the last
  int after = 0;         // idle cycles after the item
  int lines = -1;        // lines sent, fewer than the frame's for a missing line
  int short_line = -1;   // line ended early by tlast on short_beat
  int short_beat = 0;
  int long_line = -1;    // line with long_extra beats beyond W/4
  int long_extra = 1;
};

int send_frame(FramePtr f, const StreamOpts &o);
int send_beats(const std::vector<Beat> &beats, const StreamOpts &o);
void send_idle(int cycles);
bool stream_idle();
void wait_stream(uint64_t timeout = 50000000);
uint32_t frame_number(int tag);     // number the model gave the item's tuser beat, 0 if none
uint64_t last_beat_edge(int tag);   // edge of the item's last transferred beat
uint64_t beats_transferred();
uint64_t tready_low_cycles();

// RESET
// rst_n low for cycles edges. release_beats, when given, are driven back to
// back from edge r, the first edge at which rst_n is sampled high. The first
// APB access completes at edge r + 5, or at r + 3 with early_apb.
void reset(int cycles, const std::vector<Beat> &release_beats = {}, bool early_apb = false);
uint64_t release_edge();  // edge r of the last release

// MEMORY AND BUS
struct BusConfig {
  double ar = 0.7;
  double r = 0.7;
  double aw = 0.7;
  double w = 0.7;
  int rd_lat_min = 2;
  int rd_lat_max = 20;
  int wr_lat_min = 1;
  int wr_lat_max = 12;
};
void bus(const BusConfig &c);
void mem_put(uint32_t addr, const std::vector<uint8_t> &bytes);  // memory and model
void mem_get(uint32_t addr, uint8_t *out, size_t len);
void mem_error(uint32_t addr, uint32_t len, bool on);            // RRESP SLVERR on these beats
void mem_error_resp(uint32_t addr, uint32_t len, int resp);      // RRESP resp on these beats, OKAY clears
void fail_write(uint64_t nth);  // BRESP SLVERR on the nth write burst counted from reset
void fail_write_resp(uint64_t nth, int resp);
void fail_write_clear();  // drops every planned write error
uint64_t writes_seen();
// Read bursts as accepted on the address channel, and read beats answered
// with an error, with the beat's place in its burst
struct ReadBurst {
  uint32_t addr;
  int beats;
};
struct ErrorBeat {
  uint32_t addr;
  int beat;
  int beats;
  int resp;
};
const std::vector<ReadBurst> &read_bursts();
const std::vector<ErrorBeat> &error_beats_served();
void read_log_clear();
// Responses that break rules the block must ignore
enum { QUIRK_RLAST = 1, QUIRK_RID = 2, QUIRK_BID = 4 };
void axi_quirks(int mask);
uint64_t rlast_early_beats();    // rlast driven on a beat that is not its burst's last
uint64_t rlast_missing_beats();  // rlast low on a burst's last beat
uint64_t rid_values_driven();    // read beats driven with a non-zero rid
uint64_t bid_values_driven();    // write responses driven with a non-zero bid

// RECORDS
struct Record {
  uint32_t w[64];
  uint32_t slot;
  bool okay;
  uint64_t edge;
};
using RecordHook = std::function<void(const Record &)>;
void on_record(RecordHook hook);  // called for every write response after the model check
uint64_t records_checked();
void ring_setup(uint32_t base, uint32_t slots);
void ring_reader(uint64_t period);  // software-like reader advancing RING_RD
void ring_reader_stop();
uint64_t ring_records_read();
void drain(uint64_t timeout);       // until the model expects no more records

// TRIGGERS AND INTERRUPT
bool irq_level();  // irq_o at the last edge
uint64_t triggers_expected();
uint64_t triggers_seen();

// CASES
struct Ensemble {
  std::vector<uint8_t> image;
  std::string npz;
  uint32_t model_id = 0;
  int classes = 4;
  int32_t thr[4] = {0, 0, 0, 0};
  hbd_ref_ens_t ens{};
};

struct Case {
  std::string name;
  std::string dir;
  int width = 0;
  int height = 0;
  int pixel_w = 16;
  std::map<std::string, long> set;
  std::vector<FramePtr> frames;
  std::vector<std::string> frame_kind;  // scene or the directed kind
  std::vector<Ensemble> ens;
  std::map<std::string, std::pair<std::vector<uint8_t>, int>> broken;  // image and its cause
  std::vector<uint8_t> inject;
  int inj_frames = 0;
  int inj_tiles = 0;
};
const Case &load_case(const std::string &name);
bool have_case(const std::string &name);

// MEASUREMENT
// Registers a pixel frame for the accuracy figures. Its tile records are set
// against the double-precision ensemble of the model ID they carry, on the
// model's double features of the frame (32 a tile).
void measure_frame(int tag, const std::vector<double> &dbl, int tiles);
// Makes a model's records and tile figures known by its ID, and writes its
// records out for the onnxruntime check after the run.
void onnx_register(const Ensemble &e);
void report_figures(bool enforce);

// TESTS
using TestFn = std::function<void()>;
void register_test(const std::string &name, uint64_t budget, TestFn fn);

void test_review_inject_discard();
void test_review_no_model();
void test_review_hist_pending();
void test_review_inject_decision();
void test_review_ready_corrupt();
void test_review_store_rules();
void test_review_inject_error();
void test_review_scrub_rate();
void test_spec_registers();
void test_spec_apply();
void test_spec_persist();
void test_spec_ring();
void test_spec_clear_edge();
void test_spec_pixels();
void test_spec_inject();
void test_spec_meet();
void test_inject_refused();
void test_reset_release();
void test_edge_swap();
void test_edge_swap_again();
void test_edge_ring_config();
void test_edge_status_commands();
void test_edge_trigger();
void test_edge_counters();
void test_edge_irq_beats();
void test_reset_edges();
void test_port_pprot();
void test_port_axi();

}  // namespace tb

#endif
