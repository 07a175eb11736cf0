// RECORD MONITOR AND SCOREBOARD
typedef struct {
  response_t r;
  longint unsigned edge_n;
} written_t;

typedef struct {byte unsigned b[256];} record_bytes_t;

class hbd_record_scoreboard;
  virtual hbd_axi_wr_if vif;
  hbd_memory memory;

  hbd_record_hook hooks[$];
  record_t log[$];
  longint unsigned records_total;
  int unsigned ring_base;
  int unsigned ring_size;
  int unsigned ring_rd_sw;
  int unsigned ring_wr_checked;  // slot after the last record the scoreboard has taken
  bit ring_on;
  int ring_generation;
  longint unsigned ring_read;
  record_bytes_t ring_shadow[int unsigned];

  // The model makes a band's tile records when the band's last tlast passes,
  // while the block may write a tile whose segment ends early in that line
  // before it. Such a record waits here until the model has made it.
  written_t deferred[$];
  localparam longint unsigned DEFER_MAX = 20000;
  localparam int RECORDS_KEPT = 1024;  // records_log() holds the newest

  function new(virtual hbd_axi_wr_if vif, hbd_memory memory);
    this.vif = vif;
    this.memory = memory;
  endfunction

  function void ring_config(int unsigned value, bit is_base);
    if (is_base) ring_base = value;
    else ring_size = value;
    ring_shadow.delete();
  endfunction

  static function int unsigned word(const ref byte unsigned b[256], input int i);
    return {b[4*i+3], b[4*i+2], b[4*i+1], b[4*i]};
  endfunction

  function void record_check(const ref written_t d);
    record_t rec;
    byte unsigned exp_bytes[256];
    byte unsigned mask_bytes[256];
    string msg;
    int rc;
    for (int i = 0; i < 64; i++) rec.w[i] = word(d.r.bytes, i);
    // Slot addresses wrap modulo 2^32, so the offset from the base is taken
    // in 32 bits and may come from an address below it.
    rec.slot = ring_size != 0 ? (d.r.addr - ring_base) / 256 : 0;
    rec.addr = d.r.addr;
    rec.okay = d.r.resp == 0;
    rec.edge_n = d.edge_n;
    `CHECK((d.r.addr - ring_base) % 256 == 0 && (ring_size == 0 || rec.slot < ring_size),
           ("record written at 0x%08x outside the ring at 0x%08x of %0d slots", d.r.addr,
            ring_base, ring_size))

    rc = hbd_tb_rec_write(ref_model, int'(rec.okay), rec.slot, d.r.bytes, exp_bytes, mask_bytes, msg);
    records_total++;
    if (rc != 1) begin
      int shown = 0;
      check_fail($sformatf("record %0d written at edge %0d (type %0d, frame %0d, tile %0d, slot %0d): %s",
                           records_total, d.edge_n, rec.w[0] & 32'hFF, rec.w[1],
                           (rec.w[0] >> 16) & 32'h3F, rec.slot, msg));
      for (int i = 0; i < 64 && rc == 0 && shown < 8; i++) begin
        int unsigned e = word(exp_bytes, i);
        int unsigned m = word(mask_bytes, i);
        if (((rec.w[i] ^ e) & m) != 0) begin
          info($sformatf("  word %2d: got 0x%08x expected 0x%08x mask 0x%08x", i, rec.w[i], e, m));
          shown++;
        end
      end
    end else begin
      check_pass();
    end
    if (verbose)
      info($sformatf("record type %0d frame %0d tile %0d flags 0x%02x slot %0d resp %0d, written at edge %0d",
                     rec.w[0] & 32'hFF, rec.w[1], (rec.w[0] >> 16) & 32'h3F,
                     (rec.w[0] >> 8) & 32'hFF, rec.slot, d.r.resp, d.edge_n));
    if (rec.okay && ring_size != 0) ring_wr_checked = (rec.slot + 1) % ring_size;
    log.push_back(rec);
    if (log.size() > RECORDS_KEPT) void'(log.pop_front());
    foreach (hooks[i]) hooks[i].seen(rec);
  endfunction

  function void records_due(longint unsigned n);
    while (deferred.size() != 0) begin
      hbd_ref_advance(ref_model, n);
      if (hbd_ref_rec_pending(ref_model) > 0) begin
        written_t d = deferred.pop_front();
        record_check(d);
      end else if (n - deferred[0].edge_n > DEFER_MAX) begin
        written_t d = deferred.pop_front();
        check_fail($sformatf("record written at edge %0d (type %0d, frame %0d, tile %0d) that the model never made",
                             d.edge_n, d.r.bytes[0], word(d.r.bytes, 1), d.r.bytes[2] & 8'h3F));
      end else begin
        break;
      end
    end
  endfunction

  function void record_response(longint unsigned n, int bresp);
    written_t d;
    if (memory.b_queue.size() == 0) begin
      check_fail("write response with no complete burst in the memory model");
      return;
    end
    d.r = memory.b_queue.pop_front();
    d.edge_n = n;
    `CHECK(bresp == d.r.resp, ("BRESP %0d, memory model sent %0d", bresp, d.r.resp))
    if (d.r.resp == 0 && ring_size != 0) ring_shadow[(d.r.addr-ring_base)/256].b = d.r.bytes;
    deferred.push_back(d);
    records_due(n);
  endfunction

  // SAMPLE OF ONE EDGE
  function void sample_response(longint unsigned n);
    if (vif.cb.bvalid && vif.cb.bready) record_response(n, int'(vif.cb.bresp));
  endfunction

  function void reset();
    ring_on = 1'b0;
    ring_base = 0;
    ring_size = 0;
    ring_shadow.delete();
    deferred.delete();
  endfunction
endclass

// TRIGGER AND INTERRUPT MONITOR
typedef struct {
  longint unsigned set;
  int unsigned width;
  bit bad;
  longint unsigned first_bad;
} window_t;

class hbd_trigger_monitor;
  virtual hbd_pins_if vif;
  window_t windows[$];
  longint unsigned expected;
  longint unsigned seen;
  bit trig_prev;
  bit trig_stray;
  bit irq_sampled;

  function new(virtual hbd_pins_if vif);
    this.vif = vif;
  endfunction

  function void sample_irq();
    irq_sampled = vif.cb.irq_o;
  endfunction

  function void sample(longint unsigned n);
    longint unsigned set;
    int unsigned width;
    bit trig = vif.cb.trigger_o;
    bit in_window = 1'b0;
    while (hbd_ref_pop_trigger(ref_model, set, width) != 0) begin
      windows.push_back('{set: set, width: width, bad: 1'b0, first_bad: 0});
      expected++;
    end
    if (trig && !trig_prev) seen++;

    foreach (windows[i]) begin
      if (n >= windows[i].set + 1 && n <= windows[i].set + windows[i].width) begin
        in_window = 1'b1;
        if (!trig && !windows[i].bad) begin
          windows[i].bad = 1'b1;
          windows[i].first_bad = n;
        end
      end
    end
    if (trig && !in_window) begin
      if (!trig_stray)
        check_fail($sformatf("trigger_o high at edge %0d with no trigger expected (next expected from edge %0d)",
                             n, windows.size() != 0 ? longint'(windows[0].set + 1) : -64'sd1));
      trig_stray = 1'b1;
    end else begin
      trig_stray = 1'b0;
    end
    while (windows.size() != 0 && n > windows[0].set + windows[0].width) begin
      window_t w = windows.pop_front();
      `CHECK(!w.bad, ("trigger expected high at edges %0d to %0d, low at edge %0d", w.set + 1,
                      w.set + w.width, w.first_bad))
    end
    trig_prev = trig;
  endfunction

  // Pulses the reset cancels are no longer expected. A pulse already
  // sampled high was seen and stays expected, although the reset cuts it short.
  function void reset();
    foreach (windows[i]) if (windows[i].set + 1 > edge_n) expected--;
    windows.delete();
    trig_prev = 1'b0;
    trig_stray = 1'b0;
  endfunction
endclass
