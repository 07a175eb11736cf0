// SHADOWED SET
// A set is a list of register offsets and values, in offset order.
typedef struct {
  int unsigned offset;
  int unsigned value;
} hbd_spec_reg_t;
typedef hbd_spec_reg_t hbd_spec_set_t[$];

class hbd_spec_trial;
  string rule;
  hbd_spec_set_t changes;
  hbd_frame frame;
  int outcome;

  function new(string rule, hbd_spec_set_t changes, hbd_frame frame = null, int outcome = 0);
    this.rule = rule;
    this.changes = changes;
    this.frame = frame;
    this.outcome = outcome;
  endfunction
endclass

typedef enum int {
  SPEC_PIXEL_PLAIN,
  SPEC_PIXEL_NO_SAT,
  SPEC_PIXEL_ALL_SAT,
  SPEC_PIXEL_EMPTY
} hbd_spec_pixel_e;

typedef class hbd_spec_pixel_hook;
typedef class hbd_spec_inject_hook;

class hbd_tests_spec extends hbd_tests_base;

  // MEMORY MAP
  localparam int unsigned RING_OTHER = 32'h0090_0000;
  localparam int HOLD_B = 4;  // BVALID held

  // REGISTER OFFSETS BY ACCESS TYPE
  localparam int unsigned READ_WRITE[14] = '{
      REG_IRQ_ENABLE, REG_MODEL_ADDR, REG_MODEL_LEN, REG_SCRUB_INT,
      REG_ECC_INJ, REG_ECC_INJ_WORD, REG_RING_BASE, REG_RING_SIZE,
      REG_RING_RD, REG_INJ_ADDR, REG_INJ_FRAMES, REG_INJ_TILES,
      REG_TS_LOAD_LO, REG_TS_LOAD_HI};
  localparam int unsigned READ_ONLY[14] = '{
      REG_ID, REG_BUILD0, REG_BUILD1, REG_STATUS,
      REG_LOAD_STATUS, REG_INJ_STATUS, REG_FRAME_NUM, REG_MODEL_ID0,
      REG_MODEL_ID1, REG_RING_WR, REG_TS_LO, REG_TS_HI,
      REG_REC_INFLIGHT, REG_CNT_TRIG_LATE};
  localparam int unsigned UNLISTED[22] = '{
      'h00C, 'h034, 'h038, 'h03C, 'h084, 'h088, 'h08C, 'h0A4,
      'h0A8, 'h0AC, 'h0CC, 'h0E0, 'h0FC, 'h100, 'h13C, 'h184,
      'h1FC, 'h250, 'h2FC, 'h400, 'h800, 'hFFC};

  typedef struct {
    int k;
    int n;
    int width;
    int mode;
    string pattern;
  } persist_step_t;

  function longint unsigned budget(string name);
    case (name)
      "spec_registers": return 1000000;
      "spec_apply": return 2000000;
      "spec_persist": return 3000000;
      "spec_ring": return 3000000;
      "spec_clear_edge": return 1000000;
      "spec_pixels": return 3000000;
      "spec_inject": return 3000000;
      "spec_meet": return 4000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "spec_registers": spec_registers();
      "spec_apply": spec_apply();
      "spec_persist": spec_persist();
      "spec_ring": spec_ring();
      "spec_clear_edge": spec_clear_edge();
      "spec_pixels": spec_pixels();
      "spec_inject": spec_inject();
      "spec_meet": spec_meet();
    endcase
  endtask

  function new();
    timestamp_load = 64'h0000_0001_0001_0000;
  endfunction

  // SET HELPERS
  function hbd_spec_set_t regs(int unsigned flat[]);
    hbd_spec_set_t s;
    for (int i = 0; i + 1 < flat.size(); i += 2) s.push_back('{flat[i], flat[i+1]});
    return s;
  endfunction

  function hbd_spec_set_t case_set(hbd_case c, hbd_ensemble e);
    hbd_spec_set_t s;

    s = regs('{REG_FRAME_W, 32'(c.width),
               REG_FRAME_H, 32'(c.height),
               REG_TILE_LOG2, 32'(c.value("tile_log2")),
               REG_GRID_X0, 32'(c.value("grid_x0")),
               REG_GRID_Y0, 32'(c.value("grid_y0")),
               REG_TILES_X, 32'(c.value("tiles_x")),
               REG_TILES_Y, 32'(c.value("tiles_y")),
               REG_PEDESTAL, 32'(c.value("pedestal")),
               REG_SAT_LEVEL, 32'(c.value("sat_level")),
               REG_BRIGHT_THR, 32'(c.value("bright_thr"))});
    for (int unsigned i = 0; i < 4; i++)
      s.push_back('{REG_CLASS_THR0 + 4 * i, e != null ? 32'(e.thr[i]) : RST_CLASS_THR});
    s.push_back('{REG_PERSIST, 1 << PERSIST_K_LSB | 1 << PERSIST_N_LSB});
    s.push_back('{REG_RECORD_MODE, 2});
    s.push_back('{REG_TRIG_WIDTH, 4});
    return s;
  endfunction

  function hbd_spec_set_t changed(hbd_spec_set_t s, hbd_spec_set_t changes);
    foreach (changes[i])
      foreach (s[j])
        if (s[j].offset == changes[i].offset) s[j].value = changes[i].value;
    return s;
  endfunction

  task write_set(hbd_spec_set_t s);
    foreach (s[i]) wr(s[i].offset, s[i].value);
  endtask

  function int unsigned persist(int k, int n);
    return 32'(k) << PERSIST_K_LSB | 32'(n) << PERSIST_N_LSB;
  endfunction

  function hbd_spec_set_t thresholds(int unsigned thr);
    hbd_spec_set_t s;
    for (int unsigned i = 0; i < 4; i++) s.push_back('{REG_CLASS_THR0 + 4 * i, thr});
    return s;
  endfunction

  function hbd_spec_set_t joined(hbd_spec_set_t a, hbd_spec_set_t b);
    foreach (b[i]) a.push_back(b[i]);
    return a;
  endfunction

  function hbd_spec_trial trial(string rule, hbd_spec_set_t changes, hbd_frame frame = null,
                                int outcome = 0);
    hbd_spec_trial t = new(rule, changes, frame, outcome);
    return t;
  endfunction

  // STIMULUS
  function int scene_frames(hbd_case c);
    int n = 0;
    foreach (c.frame_kind[i]) n += c.frame_kind[i] == "scene";
    return n;
  endfunction

  function int frame_index(hbd_case c, string kind);
    foreach (c.frame_kind[i])
      if (c.frame_kind[i] == kind) return i;
    check(0, $sformatf("case %s has no %s frame", c.name, kind));
    return 0;
  endfunction

  function hbd_frame scene(hbd_case c, int i);
    return c.frames[i % scene_frames(c)];
  endfunction

  function beat_t blank_beat();
    beat_t b;
    b.data = 0;
    b.user = 0;
    b.last = 0;
    return b;
  endfunction

  // A tuser beat with tlast is a frame start that a short line discards at once.
  function beat_t pulse_beat();
    beat_t b = blank_beat();
    b.user = 1;
    b.last = 1;
    return b;
  endfunction

  task frame_pulse();
    beats_t beats;
    beats.push_back(pulse_beat());
    void'(send_beats(beats, back_to_back(8)));
    wait_stream();
    wait_cycles(16);
  endtask

  static function int rec_type(record_t r);
    return int'(r.w[0] & 'hFF);
  endfunction

  static function int unsigned rec_flags(record_t r);
    return (r.w[0] >> 8) & 'hFF;
  endfunction

  task closing_checks();
    int unsigned regs_read[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                                  REG_FRAME_NUM, REG_RING_WR, REG_RING_RD, REG_REC_INFLIGHT};
    closing_sequence(regs_read, 1);
  endtask

  function bit timestamp_near(longint unsigned ts0, longint unsigned loaded, longint unsigned value,
                              longint unsigned at);
    longint unsigned want = ts0 + (at - 1 - loaded);
    return value == want || value + 1 == want;
  endfunction

  // REGISTER MAP
  // Reset values of every word offset, field masks and byte strobes on every
  // read-write and shadowed register, PSLVERR with no effect on read-only and
  // unlisted offsets, ignored address bits 1:0, byte strobes on CTRL, irq_o
  // against IRQ_ENABLE, and the TS_HI latch across a carry out of TS_LO.
  task spec_registers();
    int unsigned patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_F00F, 32'h5A3C_0FF0};
    int unsigned reset_set[17] = '{
        RST_FRAME_W, RST_FRAME_H, RST_TILE_LOG2, RST_GRID_X0,
        RST_GRID_Y0, RST_TILES_X, RST_TILES_Y, RST_PEDESTAL,
        RST_SAT_LEVEL, RST_BRIGHT_THR, RST_CLASS_THR, RST_CLASS_THR,
        RST_CLASS_THR, RST_CLASS_THR, RST_PERSIST, RST_RECORD_MODE,
        RST_TRIG_WIDTH};
    int unsigned writable[$];
    int unsigned refused[$];
    beats_t stray;
    int unsigned value;
    int unsigned status;
    int unsigned lo;
    int unsigned hi;
    longint unsigned ts0 = 64'h0000_0007_FFFF_F000;
    longint unsigned loaded;
    longint unsigned at;
    bit ok;

    for (int unsigned a = 0; a < 'h1000; a += 4) rd(a);
    for (int unsigned low = 1; low < 4; low++) begin
      rd(REG_ID | low);
      rd(REG_BUILD1 | low);
      rd((REG_TILES_X + REG_LIVE_OFS) | low);
    end

    // read-write and shadowed registers
    foreach (READ_WRITE[i]) writable.push_back(READ_WRITE[i]);
    for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) writable.push_back(a);
    foreach (writable[i]) begin
      int unsigned a = writable[i];
      foreach (patterns[j]) begin
        wr_ok(a, patterns[j], 4'hF, ok);
        `CHECK(ok, ("write of 0x%08x to 0x%03x refused", patterns[j], a))
        rd(a);
      end
      wr(a, 32'hFFFF_FFFF, 4'h5);
      rd(a);
      wr(a, 32'h0000_0000, 4'h2);
      rd(a);
      wr(a, 32'h1234_5678, 4'h8);
      rd(a);
      wr(a | 2, 32'h0000_C3C3, 4'h3);
      rd(a);
    end
    for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) rd(a + REG_LIVE_OFS);
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // read-only and unlisted offsets
    foreach (READ_ONLY[i]) refused.push_back(READ_ONLY[i]);
    for (int unsigned a = REG_FRAME_W + REG_LIVE_OFS; a <= REG_TRIG_WIDTH + REG_LIVE_OFS; a += 4)
      refused.push_back(a);
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) refused.push_back(a);
    foreach (UNLISTED[i]) refused.push_back(UNLISTED[i]);
    foreach (refused[i]) begin
      wr_ok(refused[i], 32'hFFFF_FFFF, 4'hF, ok);
      `CHECK(!ok, ("write to 0x%03x completed without PSLVERR", refused[i]))
      rd(refused[i]);
    end

    // back to the reset set, then the whole map again
    for (int unsigned i = 0; i < 17; i++) wr(REG_FRAME_W + 4 * i, reset_set[i]);
    foreach (READ_WRITE[i]) wr(READ_WRITE[i], 0);
    for (int unsigned a = 0; a < 'h300; a += 4) rd(a);

    // CTRL.CNT_CLR sits in byte 0, so it acts only with strobe 0 set
    repeat (3) stray.push_back(blank_beat());
    void'(send_beats(stray, back_to_back(4)));
    wait_stream();
    wait_cycles(4);
    rd_value(REG_CNT_STRAY, value);
    check(value == 3, "three stray beats after reset not counted");
    wr(REG_CTRL, 32'd1 << CTRL_CNT_CLR, 4'hE);
    rd_value(REG_CNT_STRAY, value);
    check(value == 3, "CTRL.CNT_CLR acted with its byte strobe off");
    wr(REG_CTRL, 32'd1 << CTRL_CNT_CLR, 4'h1);
    rd_value(REG_CNT_STRAY, value);
    check(value == 0, "CTRL.CNT_CLR did not clear CNT_STRAY");
    rd(REG_CTRL);

    // irq_o against IRQ_ENABLE, with INJ_ERR raised by a refused injection
    wr(REG_IRQ_ENABLE, 0);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    ctrl(CTRL_INJECT);
    wait_cycles(3);
    rd_value(REG_IRQ_STATUS, status);
    `CHECK(status & (32'd1 << IRQ_INJ_ERR), ("IRQ_STATUS 0x%04x after a refused injection", status))
    check(!irq_level(), "irq_o high with IRQ_ENABLE 0");
    wr(REG_IRQ_ENABLE, 32'd1 << IRQ_INJ_ERR);
    wait_cycles(3);
    check(irq_level(), "irq_o low with INJ_ERR pending and enabled");
    wr(REG_IRQ_ENABLE, ~(32'd1 << IRQ_INJ_ERR) & 32'hFFFF);
    wait_cycles(3);
    rd_value(REG_IRQ_STATUS, status);
    wait_cycles(2);
    `CHECK(irq_level() == ((status & ~(32'd1 << IRQ_INJ_ERR) & 32'hFFFF) != 0),
           ("irq_o %0d with IRQ_STATUS 0x%04x and only other sources enabled", irq_level(), status))
    wr(REG_IRQ_ENABLE, 32'd1 << IRQ_INJ_ERR);
    wr(REG_IRQ_STATUS, ~(32'd1 << IRQ_INJ_ERR) & 32'hFFFF);
    wait_cycles(3);
    check(irq_level(), "a W1C write of other bits cleared INJ_ERR");
    wr(REG_IRQ_STATUS, 32'd1 << IRQ_INJ_ERR);
    wait_cycles(3);
    check(!irq_level(), "irq_o high after INJ_ERR was cleared");
    rd(REG_IRQ_STATUS);

    // TS_HI keeps what the last TS_LO read latched, across a carry into bit 32
    wr(REG_TS_LOAD_LO, ts0[31:0]);
    wr(REG_TS_LOAD_HI, ts0[63:32]);
    ctrl(CTRL_TS_LOAD);
    loaded = last_access_edge();
    rd_value(REG_TS_LO, lo);
    at = last_access_edge();
    `CHECK(timestamp_near(ts0, loaded, {32'd7, lo}, at),
           ("TS_LO 0x%08x at edge %0d, %0d edges after the load", lo, at, at - loaded))
    wait_cycles(6000);
    rd_value(REG_TS_HI, hi);
    `CHECK(hi == 7, ("TS_HI %0d after the carry with no new TS_LO read, the latched 7 expected", hi))
    rd_value(REG_TS_LO, lo);
    at = last_access_edge();
    rd_value(REG_TS_HI, hi);
    `CHECK(timestamp_near(ts0, loaded, {hi, lo}, at),
           ("timestamp 0x%08x%08x at edge %0d after the carry", hi, lo, at))
    rd(REG_STATUS);
  endtask

  // SET VALIDITY
  // Every rule of a valid set is broken on its own where the other rules
  // allow it, and each apply is taken by a frame start that a short line then
  // discards. Sets on the limits of every rule follow and must be taken, then
  // a scored frame under the case's set.
  task spec_apply();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_spec_set_t good;
    hbd_spec_set_t s;
    hbd_spec_trial refused[$];
    hbd_spec_trial taken[$];
    int tmax = 0;
    int unsigned value;
    int unsigned refusals;
    int unsigned count;
    int unsigned irq;
    int unsigned status;
    int unsigned shorts;

    while ((2 << tmax) <= build.tile_max) tmax++;
    bring_up();

    // With no LIVE bank both loads target bank 0, so the second overwrites a
    // READY bank and is the one swapped in.
    load(IMAGE_B, c.ens[1].image);
    rd(REG_MODEL_ID0);
    load(IMAGE_A, e.image);
    rd_value(REG_MODEL_ID0, value);
    check(value == e.model_id, "READY bank 0 not overwritten by the second load");
    rd(REG_MODEL_ID1);
    good = case_set(c, e);
    write_set(good);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], traffic()));
    settle();

    // refused sets
    refused.push_back(trial("FRAME_W not a multiple of 4", regs('{REG_FRAME_W, 258})));
    refused.push_back(trial("FRAME_W below 64", regs('{REG_FRAME_W, 60})));
    refused.push_back(trial("FRAME_W above 4096", regs('{REG_FRAME_W, 4100})));
    refused.push_back(trial("FRAME_H not a multiple of 4", regs('{REG_FRAME_H, 262})));
    refused.push_back(trial("FRAME_H above 4096", regs('{REG_FRAME_H, 4100})));
    refused.push_back(trial("FRAME_H zero", regs('{REG_FRAME_H, 0})));
    refused.push_back(trial("TILE_LOG2 below 6", regs('{REG_TILE_LOG2, 5})));
    refused.push_back(trial("TILE_LOG2 above log2 TILE_MAX",
                            regs('{REG_TILE_LOG2, tmax + 1, REG_FRAME_W, 4096, REG_FRAME_H, 4096,
                                   REG_TILES_X, 1, REG_TILES_Y, 1})));
    refused.push_back(trial("GRID_X0 not a multiple of 4", regs('{REG_GRID_X0, 2, REG_TILES_X, 3})));
    refused.push_back(trial("TILES_X zero", regs('{REG_TILES_X, 0})));
    refused.push_back(trial("TILES_X above 8",
                            regs('{REG_TILES_X, 9, REG_TILES_Y, 1, REG_FRAME_W, 1024})));
    refused.push_back(trial("TILES_Y zero", regs('{REG_TILES_Y, 0})));
    refused.push_back(trial("TILES_Y above 64",
                            regs('{REG_TILES_Y, 65, REG_TILES_X, 1, REG_FRAME_H, 4096})));
    refused.push_back(trial("TILES_X * TILES_Y above 64",
                            regs('{REG_TILES_X, 2, REG_TILES_Y, 33, REG_FRAME_H, 2112})));
    refused.push_back(trial("grid beyond FRAME_W", regs('{REG_GRID_X0, 4})));
    refused.push_back(trial("grid beyond FRAME_H", regs('{REG_GRID_Y0, 1})));
    refused.push_back(trial("k zero", regs('{REG_PERSIST, persist(0, 1)})));
    refused.push_back(trial("k above n", regs('{REG_PERSIST, persist(3, 2)})));
    refused.push_back(trial("n above 16", regs('{REG_PERSIST, persist(1, 17)})));
    refused.push_back(trial("RECORD_MODE 3", regs('{REG_RECORD_MODE, 3})));
    refused.push_back(trial("TRIG_WIDTH zero", regs('{REG_TRIG_WIDTH, 0})));

    // W and H of at least 64 give at least 1,024 beats, so the frame length
    // rule can be broken only in a build with L of 1,024 or more.
    if (build.latency >= 1024)
      refused.push_back(trial("W * H / 4 not above L",
                              regs('{REG_FRAME_W, 64, REG_FRAME_H, 64, REG_TILES_X, 1, REG_TILES_Y, 1})));
    else
      info($sformatf({"frame length rule W * H / 4 > L not broken: L = %0d is below the 1,024 beats",
                      " of the smallest frame"}, build.latency));

    rd_value(REG_CNT_APPLY_REF, refusals);
    foreach (refused[i]) begin
      hbd_spec_trial t = refused[i];
      write_set(changed(good, t.changes));
      ctrl(CTRL_APPLY);
      frame_pulse();
      refusals++;
      rd_value(REG_CNT_APPLY_REF, count);
      rd_value(REG_IRQ_STATUS, irq);
      rd_value(REG_STATUS, status);
      `CHECK(count == refusals && (irq & (32'd1 << IRQ_APPLY_ERR)) && !(status & (32'd1 << STAT_APPLY_PEND)),
             ("%s: CNT_APPLY_REF %0d (expected %0d), IRQ_STATUS 0x%04x, STATUS 0x%08x", t.rule, count,
              refusals, irq, status))
      foreach (good[j]) begin
        rd_value(good[j].offset + REG_LIVE_OFS, value);
        `CHECK(value == good[j].value, ("%s: live copy of 0x%03x changed", t.rule, good[j].offset))
      end
      foreach (t.changes[j]) rd(t.changes[j].offset);
      wr(REG_IRQ_STATUS, 32'd1 << IRQ_APPLY_ERR);
    end

    // sets on the limits
    taken.push_back(trial("64 tiles of 8 x 8",
                          regs('{REG_FRAME_W, 512, REG_FRAME_H, 512, REG_TILES_X, 8, REG_TILES_Y, 8})));
    taken.push_back(trial("FRAME_W 4096 and FRAME_H 64",
                          regs('{REG_FRAME_W, 4096, REG_FRAME_H, 64, REG_TILES_X, 8, REG_TILES_Y, 1})));
    taken.push_back(trial("TILES_Y 64", regs('{REG_FRAME_H, 4096, REG_TILES_X, 1, REG_TILES_Y, 64})));
    taken.push_back(trial("TILE_LOG2 at log2 TILE_MAX",
                          regs('{REG_TILE_LOG2, tmax, REG_FRAME_W, 1 << tmax, REG_FRAME_H, 1 << tmax,
                                 REG_TILES_X, 1, REG_TILES_Y, 1})));
    taken.push_back(trial("grid at the bottom right",
                          regs('{REG_GRID_X0, 192, REG_GRID_Y0, 191, REG_TILES_X, 1, REG_TILES_Y, 1})));
    taken.push_back(trial("k = n = 16", regs('{REG_PERSIST, persist(16, 16)})));
    taken.push_back(trial("RECORD_MODE 0 and TRIG_WIDTH 255",
                          regs('{REG_RECORD_MODE, 0, REG_TRIG_WIDTH, 255})));
    foreach (taken[i]) begin
      hbd_spec_trial t = taken[i];
      s = changed(good, t.changes);
      write_set(s);
      ctrl(CTRL_APPLY);
      frame_pulse();
      rd_value(REG_CNT_APPLY_REF, value);
      `CHECK(value == refusals, ("%s: apply refused", t.rule))
      foreach (s[j]) begin
        rd_value(s[j].offset + REG_LIVE_OFS, value);
        `CHECK(value == s[j].value, ("%s: live copy of 0x%03x not taken", t.rule, s[j].offset))
      end
      rd(REG_STATUS);
    end

    write_set(good);
    ctrl(CTRL_APPLY);
    void'(send_frame(c.frames[1], traffic()));
    void'(send_frame(c.frames[2], traffic()));
    closing_checks();
    rd_value(REG_CNT_SHORT, shorts);
    `CHECK(shorts == refused.size() + taken.size(),
           ("CNT_SHORT %0d after %0d frame pulses", shorts, refused.size() + taken.size()))
  endtask

  // PERSISTENCE
  // k-of-n persistence on one-band frames whose hits are set by the class
  // thresholds, applied frame by frame. A step gives k, n, the trigger width,
  // the record mode and a pattern of hits (H), misses (M) and frames that a
  // short line discards (D), which must leave persistence unchanged. The
  // expected triggers are counted here from the rule, apart from the model.
  task spec_persist();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int scenes = scene_frames(c);
    int side = 128;
    hbd_frame frames[$];
    hbd_spec_set_t base;
    persist_step_t steps[4] = '{
        '{2, 3, 1, 0, "HMHHMMHMDHHHM"},
        '{4, 16, 255, 1, "HHMHMMMMMMMMMMMMHHDMH"},
        '{16, 16, 7, 0, "HHHHHHHHHHHHHHHHMH"},
        '{1, 1, 4, 0, "MHD"}};
    int entries[$] = '{0};  // decided frames, 1 for a hit, oldest first
    longint unsigned expected = 0;
    int frame = 1;
    int unsigned value;

    for (int j = 0; j < scenes; j++) frames.push_back(crop(c.frames[j], side));
    bring_up();
    onnx_register(e);
    load(IMAGE_A, e.image);
    base = changed(case_set(c, e), regs('{REG_FRAME_W, side, REG_FRAME_H, side, REG_TILE_LOG2, 6,
                                          REG_GRID_X0, 0, REG_GRID_Y0, 0, REG_TILES_X, 2,
                                          REG_TILES_Y, 2, REG_RECORD_MODE, 1}));
    base = changed(base, thresholds(NEVER_HIT));
    write_set(base);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(frames[0], traffic()));
    settle();

    foreach (steps[i]) begin
      persist_step_t s = steps[i];
      for (int p = 0; p < s.pattern.len(); p++, frame++) begin
        byte kind = s.pattern[p];
        bit hit = kind == "H";
        stream_opts_t o;
        int window = 0;

        write_set(joined(thresholds(hit ? ALWAYS_HIT : NEVER_HIT),
                         regs('{REG_PERSIST, persist(s.k, s.n), REG_TRIG_WIDTH, s.width,
                                REG_RECORD_MODE, s.mode})));
        ctrl(CTRL_APPLY);
        o = back_to_back(200);
        if (kind == "D") begin
          o.short_line = side / 2;
          o.short_beat = 3;
        end
        void'(send_frame(frames[frame % scenes], o));
        wait_stream();
        if (kind == "D") continue;
        entries.push_back(hit ? 1 : 0);
        for (int j = 0; j < s.n && j < entries.size(); j++) window += entries[entries.size() - 1 - j];
        if (hit && window >= s.k) expected++;
      end
      settle();
    end
    write_set(base);
    ctrl(CTRL_APPLY);
    void'(send_frame(frames[1], traffic()));
    closing_checks();
    `CHECK(triggers_seen() == expected,
           ("trigger_o rose %0d times, the persistence rule gives %0d", triggers_seen(), expected))
    rd_value(REG_CNT_TRIGGERS, value);
    check(value == expected, "CNT_TRIGGERS against the persistence rule");
    info($sformatf("persistence: %0d triggers over %0d pattern frames", expected, frame - 1));
  endtask

  // RING POINTERS
  // RING_SIZE 0 and 1 take no record. A ring of 3 slots with software away
  // takes exactly 2, and a reader then lets the write pointer wrap. A write
  // to RING_BASE sets both pointers to 0. CTRL.CNT_CLR with records held in
  // the buffer loads CNT_REC_MADE with REC_INFLIGHT.
  task spec_ring();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int scenes = scene_frames(c);
    int side = 128;
    hbd_frame frames[$];
    hbd_spec_set_t base;
    int unsigned ring_sizes[2] = '{0, 1};
    int n = 0;
    int unsigned overflow;
    int unsigned value;
    int unsigned status;
    int unsigned inflight;
    int unsigned made;
    int unsigned written;
    int unsigned dropped;
    int unsigned failed;
    longint unsigned writes;
    bit ok;

    for (int j = 0; j < scenes; j++) frames.push_back(crop(c.frames[j], side));
    bring_up(0);
    onnx_register(e);
    load(IMAGE_A, e.image);
    base = changed(case_set(c, e), regs('{REG_FRAME_W, side, REG_FRAME_H, side, REG_TILE_LOG2, 6,
                                          REG_GRID_X0, 0, REG_GRID_Y0, 0, REG_TILES_X, 2,
                                          REG_TILES_Y, 2, REG_RECORD_MODE, 1}));
    write_set(base);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));

    // no slot, then one slot, so every record is dropped and nothing written
    foreach (ring_sizes[i]) begin
      int unsigned slots = ring_sizes[i];
      if (slots != 0) ring_setup(RING, slots);
      rd_value(REG_CNT_REC_OVERFLOW, overflow);
      writes = writes_seen();
      void'(send_frame(frames[n++ % scenes], back_to_back(100)));
      void'(send_frame(frames[n++ % scenes], back_to_back(100)));
      settle();
      wait_cycles(400);
      rd_value(REG_CNT_REC_OVERFLOW, value);
      `CHECK(value == overflow + 2, ("RING_SIZE %0d: two frame records not dropped", slots))
      `CHECK(writes_seen() == writes, ("RING_SIZE %0d: %0d write bursts issued", slots, writes_seen() - writes))
      rd_value(REG_RING_WR, value);
      `CHECK(value == 0, ("RING_SIZE %0d: RING_WR moved", slots))
    end

    // three slots and no reader, so two records are written and two dropped
    ring_setup(RING, 3);
    rd_value(REG_CNT_REC_OVERFLOW, overflow);
    for (int j = 0; j < 4; j++) void'(send_frame(frames[n++ % scenes], back_to_back(100)));
    settle();
    drain(100000);
    rd_value(REG_CNT_REC_OVERFLOW, value);
    check(value == overflow + 2, "ring of 3 slots: not exactly two records dropped");
    rd_value(REG_RING_WR, value);
    check(value == 2, "ring of 3 slots: RING_WR not at slot 2");
    rd(REG_STATUS);

    // A reader frees the slots and the write pointer wraps twice. It ends at
    // slot 2, so the clear below is seen.
    ring_reader(150);
    for (int j = 0; j < 6; j++) void'(send_frame(frames[n++ % scenes], back_to_back(400)));
    settle();
    drain(100000);
    wait_cycles(1000);
    ring_reader_stop();
    wait_cycles(400);
    rd_value(REG_RING_WR, value);
    ok = value == 2;
    if (ok) begin
      rd_value(REG_RING_RD, value);
      ok = value == 2;
    end
    check(ok, "ring of 3 slots: pointers not at slot 2");
    `CHECK(ring_records_read() == 8, ("ring of 3 slots: the reader took %0d records", ring_records_read()))

    // a new base while the recorder is idle sets both pointers to 0
    rd_value(REG_STATUS, status);
    `CHECK(!(status & (32'd1 << STAT_REC_BUSY)),
           ("STATUS 0x%08x: recorder busy with every record written", status))
    ring_setup(RING_OTHER, 64);
    rd_value(REG_RING_WR, value);
    ok = value == 0;
    if (ok) begin
      rd_value(REG_RING_RD, value);
      ok = value == 0;
    end
    check(ok, "pointers not cleared by a RING_BASE write");
    ring_reader(300);

    // CNT_CLR with five records held in the buffer
    write_set(changed(base, regs('{REG_RECORD_MODE, 2})));
    ctrl(CTRL_APPLY);
    write_hold(HOLD_B);
    void'(send_frame(frames[n++ % scenes], back_to_back(100)));
    settle();
    wait_cycles(400);
    rd_value(REG_REC_INFLIGHT, inflight);
    `CHECK(inflight == 5, ("REC_INFLIGHT %0d with the write response held, 5 expected", inflight))
    ctrl(CTRL_CNT_CLR);
    rd_value(REG_CNT_REC_MADE, made);
    `CHECK(made == inflight, ("CNT_REC_MADE %0d after CNT_CLR with %0d records in flight", made, inflight))
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) rd(a);
    write_hold(0);
    drain(100000);
    wait_cycles(200);
    rd_value(REG_CNT_REC_WRITTEN, written);
    rd_value(REG_CNT_REC_MADE, made);
    rd_value(REG_CNT_REC_OVERFLOW, dropped);
    rd_value(REG_CNT_REC_FAILED, failed);
    rd_value(REG_REC_INFLIGHT, inflight);
    `CHECK(written == 5 && made == written + dropped + failed + inflight,
           ("after the clear: made %0d, written %0d, overflow %0d, failed %0d, in flight %0d", made,
            written, dropped, failed, inflight))

    void'(send_frame(frames[n++ % scenes], traffic()));
    closing_checks();
  endtask

  // CLEARS AGAINST EVENTS ON NEARBY EDGES
  // The events of a pixel beat are counted two edges after it, and a clear
  // or W1C at that edge leaves them counted. Three stray beats with a clear
  // at the second one's count edge leave two counted. Each other event is met
  // by a clear from one edge before its count edge to one edge after it, and
  // the short line and its DISCARD bit also from the edge of the beat itself.
  // The trigger count is met the same way around e0 + L + 1.
  localparam int COUNT_EDGE = 2;

  function int unsigned kept(int edges);
    return edges <= COUNT_EDGE ? 1 : 0;
  endfunction

  task after_stream();
    wait_stream();
    wait_cycles(8);
  endtask

  task spec_clear_edge();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int unsigned clear = 32'd1 << CTRL_CNT_CLR;
    hbd_spec_set_t good;
    hbd_frame f;
    beats_t stray;
    beats_t beats;
    stream_opts_t o;
    int tag;
    int unsigned value;
    int unsigned irq;
    int unsigned longs;
    int unsigned missing;
    int unsigned shorts;
    int unsigned refused;
    int unsigned accepted;
    int unsigned triggers;
    int unsigned tiles_x = 0;

    bring_up();
    load(IMAGE_A, e.image);
    good = case_set(c, e);
    write_set(good);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], back_to_back(1500)));

    // stray beats
    repeat (3) stray.push_back(blank_beat());
    tag = send_beats(stray, back_to_back(50));
    wr_at(REG_CTRL, clear, tag, 0, 1, COUNT_EDGE);
    after_stream();
    rd_value(REG_CNT_STRAY, value);
    `CHECK(value == 2,
           ("CNT_STRAY %0d after a clear at the count edge of the second of three stray beats, 2 expected", value))

    // short line
    beats = '{};
    beats.push_back(pulse_beat());
    for (int edges = 0; edges <= COUNT_EDGE + 1; edges++) begin
      tag = send_beats(beats, back_to_back(50));
      wr_at(REG_CTRL, clear, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_CNT_SHORT, shorts);
      `CHECK(shorts == kept(edges), ("CNT_SHORT %0d after a clear %0d edges after a short-line discard, %0d expected",
                                     shorts, edges, kept(edges)))
    end

    // W1C of DISCARD
    for (int edges = 0; edges <= COUNT_EDGE + 1; edges++) begin
      wr(REG_IRQ_STATUS, 32'd1 << IRQ_DISCARD);
      tag = send_beats(beats, back_to_back(50));
      wr_at(REG_IRQ_STATUS, 32'd1 << IRQ_DISCARD, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_IRQ_STATUS, irq);
      `CHECK(((irq >> IRQ_DISCARD) & 1) == kept(edges),
             ("IRQ_STATUS 0x%04x after a W1C of DISCARD %0d edges after the discarding beat", irq, edges))
    end

    // long line, on beat W/4 - 1 of line 0
    f = c.frames[1];
    for (int edges = COUNT_EDGE - 1; edges <= COUNT_EDGE + 1; edges++) begin
      o = back_to_back(50);
      o.lines = 1;
      o.long_line = 0;
      tag = send_frame(f, o);
      wr_at(REG_CTRL, clear, tag, 0, f.w / 4 - 1, edges);
      after_stream();
      rd_value(REG_CNT_LONG, longs);
      `CHECK(longs == kept(edges), ("CNT_LONG %0d after a clear %0d edges after a long-line discard, %0d expected",
                                    longs, edges, kept(edges)))
    end

    // missing line, by a tuser beat after two lines, which is also a short line
    for (int edges = COUNT_EDGE - 1; edges <= COUNT_EDGE + 1; edges++) begin
      o = back_to_back(0);
      o.lines = 2;
      void'(send_frame(f, o));
      tag = send_beats(beats, back_to_back(50));
      wr_at(REG_CTRL, clear, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_CNT_MISSING, missing);
      rd_value(REG_CNT_SHORT, shorts);
      `CHECK(missing == kept(edges) && shorts == kept(edges),
             ("CNT_MISSING %0d and CNT_SHORT %0d after a clear %0d edges after the tuser beat, %0d expected",
              missing, shorts, edges, kept(edges)))
    end

    // refused apply, TILES_X above 8
    foreach (good[i])
      if (good[i].offset == REG_TILES_X) tiles_x = good[i].value;
    wr(REG_TILES_X, 9);
    for (int edges = COUNT_EDGE - 1; edges <= COUNT_EDGE + 1; edges++) begin
      ctrl(CTRL_APPLY);
      tag = send_beats(beats, back_to_back(50));
      wr_at(REG_CTRL, clear, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_CNT_APPLY_REF, refused);
      `CHECK(refused == kept(edges), ("CNT_APPLY_REF %0d after a clear %0d edges after the tuser beat, %0d expected",
                                      refused, edges, kept(edges)))
    end

    // The same with the shadow written at the tuser edge, which delays the
    // apply by a cycle. APB allows no write on the edge after it.
    beats.push_back(blank_beat());
    for (int edges = COUNT_EDGE; edges <= COUNT_EDGE + 1; edges++) begin
      ctrl(CTRL_APPLY);
      tag = send_beats(beats, back_to_back(50));
      wr_at(REG_TILES_X, 9, tag, 0, 0, 0);
      wr_at(REG_CTRL, clear, tag, 0, 1, edges - 1);
      after_stream();
      rd_value(REG_CNT_APPLY_REF, refused);
      `CHECK(refused == kept(edges),
             ("CNT_APPLY_REF %0d after a clear %0d edges after a tuser beat that met a shadow write, %0d expected",
              refused, edges, kept(edges)))
    end
    wr(REG_TILES_X, tiles_x);

    // accepted frames
    for (int edges = COUNT_EDGE - 1; edges <= COUNT_EDGE + 1; edges++) begin
      hbd_frame frame = c.frames[(1 + edges) % c.frames.size()];
      tag = send_frame(frame, back_to_back(50));
      wr_at(REG_CTRL, clear, tag, frame.h - 1, frame.w / 4 - 1, edges);
      after_stream();
      rd_value(REG_CNT_ACCEPTED, accepted);
      `CHECK(accepted == kept(edges), ("CNT_ACCEPTED %0d after a clear %0d edges after the last beat, %0d expected",
                                       accepted, edges, kept(edges)))
    end

    // The specification leaves the edge of a decision open, so the clears
    // above can meet it either way. One more clear after they settle brings
    // CNT_DECIDED back in line with the model.
    settle();
    ctrl(CTRL_CNT_CLR);

    // Triggers are counted one edge after the trigger time e0 + L. Every
    // frame hits, and every record is dropped so that no write response
    // meets a clear.
    drain(200000);
    ring_setup(RING, 0);
    write_set(changed(good, joined(thresholds(ALWAYS_HIT), regs('{REG_RECORD_MODE, 0}))));
    ctrl(CTRL_APPLY);
    for (int edges = -1; edges <= 1; edges++) begin
      hbd_frame frame = c.frames[(2 + edges) % c.frames.size()];
      tag = send_frame(frame, back_to_back(50));
      wr_at(REG_CTRL, clear, tag, frame.h - 1, frame.w / 4 - 1, int'(build.latency) + 1 + edges);
      settle();
      rd_value(REG_CNT_TRIGGERS, triggers);
      `CHECK(triggers == (edges <= 0 ? 1 : 0), ("CNT_TRIGGERS %0d after a clear at edge e0 + L + %0d, %0d expected",
                                                triggers, 1 + edges, edges <= 0 ? 1 : 0))
    end
    write_set(good);
    ctrl(CTRL_APPLY);
    ring_setup(RING, RING_SLOTS);
    ring_reader(300);

    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // PIXEL LEVELS
  // SAT_LEVEL above full scale (narrow pixels only), SAT_LEVEL 0, a pedestal
  // at 0xFFFF that empties every tile while every pixel is still saturated,
  // and BRIGHT_THR 0. The tile records are compared with the model and with
  // the values the rules give.
  task spec_pixels();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_frame sat_frame = c.frames[frame_index(c, "saturated_tile")];
    hbd_spec_set_t good;
    hbd_spec_set_t unchanged;
    hbd_spec_trial steps[$];
    hbd_spec_pixel_hook current = new;
    int tiles;
    int tag;
    bit ok;

    bring_up();
    onnx_register(e);
    load(IMAGE_A, e.image);
    good = case_set(c, e);
    write_set(good);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], traffic()));
    settle();

    if (build.pixel_w < 16)
      steps.push_back(trial("SAT_LEVEL above full scale", regs('{REG_SAT_LEVEL, 1 << build.pixel_w}),
                            sat_frame, SPEC_PIXEL_NO_SAT));
    else
      info("SAT_LEVEL above full scale not tried: PIXEL_W 16 leaves no 16-bit level above it");
    steps.push_back(trial("SAT_LEVEL 0", regs('{REG_SAT_LEVEL, 0}), c.frames[1], SPEC_PIXEL_ALL_SAT));
    steps.push_back(trial("PEDESTAL 0xFFFF", regs('{REG_PEDESTAL, 'hFFFF, REG_SAT_LEVEL, 0}), c.frames[2],
                          SPEC_PIXEL_EMPTY));
    steps.push_back(trial("BRIGHT_THR 0", regs('{REG_BRIGHT_THR, 0}), c.frames[3], SPEC_PIXEL_PLAIN));
    steps.push_back(trial("the case's set", unchanged, c.frames[4], SPEC_PIXEL_PLAIN));

    on_record(current);

    tiles = int'(c.value("tiles_x") * c.value("tiles_y"));
    foreach (steps[i]) begin
      hbd_spec_trial s = steps[i];
      write_set(changed(good, s.changes));
      ctrl(CTRL_APPLY);
      tag = send_frame(s.frame, traffic());
      `WAIT_FOR(ok, frame_number(tag) != 0, 2000000, "a frame to start")
      current.frame = frame_number(tag);
      current.kind = s.outcome;
      current.what = s.rule;
      current.records = 0;
      settle();
      drain(200000);
      `CHECK(current.records == tiles, ("%s: %0d tile records, %0d expected", s.rule, current.records, tiles))
    end
    closing_checks();
  endtask

  // INJECTION RULES
  // Mode 0 with no frame triggering still writes a frame record for every
  // injected frame. INJ_TILES 0 is refused and leaves INJ_STATUS as it was.
  // One frame of 64 vectors in mode 2 under a slow write channel must drop no
  // record, because vectors wait for buffer space.
  task spec_inject();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_spec_set_t good;
    bytes_t vectors;
    hbd_spec_inject_hook counts = new;
    bus_cfg_t slow;
    int unsigned previous;
    int unsigned status;
    int unsigned irq;
    int unsigned value;
    int unsigned dropped;
    bit ok;

    bring_up();
    load(IMAGE_A, e.image);
    good = case_set(c, e);
    write_set(good);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], traffic()));
    settle();

    while (vectors.size() < 64 * 128) vectors = {vectors, c.inject};
    vectors = new[64 * 128](vectors);
    mem_put(INJECT, vectors);
    wr(REG_INJ_ADDR, INJECT);

    on_record(counts);

    // Mode 0 with no injected frame hitting, and a swap that the first
    // injected frame takes.
    load(IMAGE_B, c.ens[1].image);
    write_set(joined(thresholds(NEVER_HIT), regs('{REG_RECORD_MODE, 0})));
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP));
    wr(REG_INJ_FRAMES, 2);
    wr(REG_INJ_TILES, 4);
    ctrl(CTRL_INJECT);
    wait_inject(400000);
    drain(200000);
    `CHECK(counts.frame_records == 2 && counts.tile_records == 0,
           ("mode 0 injection: %0d frame and %0d tile records, 2 frame records expected",
            counts.frame_records, counts.tile_records))
    `CHECK(counts.injected_model == c.ens[1].model_id,
           ("injected frames scored under model %0d, the swapped-in %0d expected", counts.injected_model,
            c.ens[1].model_id))
    rd(REG_MODEL_ID0);
    rd(REG_MODEL_ID1);

    // INJ_TILES 0 refused
    rd_value(REG_INJ_STATUS, previous);
    wr(REG_IRQ_STATUS, 32'd1 << IRQ_INJ_ERR);
    wr(REG_INJ_TILES, 0);
    ctrl(CTRL_INJECT);
    wait_cycles(8);
    rd_value(REG_STATUS, status);
    rd_value(REG_IRQ_STATUS, irq);
    ok = !(status & (32'd1 << STAT_INJ_ACTIVE)) && (irq & (32'd1 << IRQ_INJ_ERR));
    if (ok) begin
      rd_value(REG_INJ_STATUS, value);
      ok = value == previous;
    end
    `CHECK(ok, ("INJ_TILES 0: STATUS 0x%08x, IRQ_STATUS 0x%04x", status, irq))

    // 64 vectors in mode 2 with a slow write channel
    slow = bus_config();
    slow.aw = 0.3;
    slow.w = 0.3;
    slow.wr_lat_min = 30;
    slow.wr_lat_max = 90;
    bus(slow);
    write_set(joined(thresholds(ALWAYS_HIT), regs('{REG_RECORD_MODE, 2})));
    ctrl(CTRL_APPLY);
    rd_value(REG_CNT_REC_OVERFLOW, dropped);
    counts.frame_records = 0;
    counts.tile_records = 0;
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 64);
    ctrl(CTRL_INJECT);
    wait_inject(2000000);
    drain(400000);
    bus(bus_config());
    rd_value(REG_CNT_REC_OVERFLOW, value);
    check(value == dropped, "64 injected vectors: records dropped for buffer space");
    `CHECK(counts.frame_records == 1 && counts.tile_records == 64,
           ("64 injected vectors: %0d frame and %0d tile records", counts.frame_records, counts.tile_records))

    write_set(good);
    ctrl(CTRL_APPLY);
    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // REQUESTS THAT MEET
  // Writes landing on or one edge after a frame's tuser beat (an apply, a
  // shadow register, an injection request), a load whose reads share the
  // master with an injection, and a clear-persistence frame discarded after
  // its first band.
  task spec_meet();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int tile = 1 << c.value("tile_log2");
    hbd_spec_set_t miss;
    hbd_spec_set_t hit;
    stream_opts_t cut;
    longint unsigned previous;
    longint unsigned start;
    int f1;
    int f3;
    int f4;
    int f5;
    int unsigned value;
    int unsigned drops;
    int unsigned status;
    bit loading;
    bit injecting;

    bring_up();
    load(IMAGE_A, e.image);
    miss = changed(case_set(c, e), joined(thresholds(NEVER_HIT), regs('{REG_RECORD_MODE, 1})));
    hit = changed(miss, thresholds(ALWAYS_HIT));
    write_set(miss);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(scene(c, 0), traffic()));
    settle();

    // an apply one edge after the tuser waits for the next frame
    previous = triggers_expected();
    write_set(hit);
    f1 = send_frame(scene(c, 1), back_to_back(300));
    void'(send_frame(scene(c, 2), back_to_back(300)));
    wr_at(REG_CTRL, 32'd1 << CTRL_APPLY, f1, 0, 0, 1);
    settle();
    `CHECK(triggers_expected() == previous + 1, ("apply one edge after the tuser: %0d triggers expected, 1 wanted",
                                               triggers_expected() - previous))

    // A shadow write on the tuser edge that takes the apply is part of the
    // set, and one an edge later is not.
    ctrl(CTRL_APPLY);
    f3 = send_frame(scene(c, 3), back_to_back(300));
    wr_at(REG_TRIG_WIDTH, 9, f3, 0, 0, 0);
    settle();
    rd_value(REG_TRIG_WIDTH + REG_LIVE_OFS, value);
    check(value == 9, "TRIG_WIDTH written on the tuser edge not applied");
    ctrl(CTRL_APPLY);
    f4 = send_frame(scene(c, 4), back_to_back(300));
    wr_at(REG_TRIG_WIDTH, 2, f4, 0, 0, 1);
    settle();
    rd_value(REG_TRIG_WIDTH + REG_LIVE_OFS, value);
    check(value == 9, "TRIG_WIDTH written after the tuser edge applied");
    rd(REG_TRIG_WIDTH);

    // an injection request on the tuser edge drops that frame
    mem_put(INJECT, c.inject);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 4);
    rd_value(REG_CNT_INJ_DROP, drops);
    f5 = send_frame(scene(c, 5), back_to_back(300));
    wr_at(REG_CTRL, 32'd1 << CTRL_INJECT, f5, 0, 0, 0);
    wait_inject(400000);
    wait_stream();
    rd_value(REG_CNT_INJ_DROP, value);
    check(value == drops + 1, "frame starting on the edge of the injection request not dropped");
    void'(send_frame(scene(c, 6), traffic()));
    settle();

    // a load and an injection share the read master
    mem_put(IMAGE_B, c.ens[1].image);
    wr(REG_MODEL_ADDR, IMAGE_B);
    wr(REG_MODEL_LEN, c.ens[1].image.size());
    wr(REG_INJ_FRAMES, 2);
    wr(REG_INJ_TILES, 16);
    wr(REG_CTRL, (32'd1 << CTRL_LOAD) | (32'd1 << CTRL_INJECT));
    loading = 1;
    injecting = 1;
    start = now();
    while ((loading || injecting) && now() - start < 2000000) begin
      wait_cycles(32);
      rd_raw(REG_STATUS, status);
      if (loading && !(status & (32'd1 << STAT_LOAD_BUSY))) begin
        hbd_ref_load_done(model(), last_access_edge());
        loading = 0;
      end
      if (injecting && !(status & (32'd1 << STAT_INJ_ACTIVE))) begin
        hbd_ref_inject_done(model(), last_access_edge());
        injecting = 0;
      end
    end
    `CHECK(!loading && !injecting, ("load or injection still running after %0d cycles", now() - start))
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);
    rd(REG_LOAD_STATUS);
    rd(REG_INJ_STATUS);
    rd(REG_MODEL_ID1);

    // k = n = 2 with every frame hitting. The first pixel frame after an
    // injection carries the clear and is discarded after its first band, so
    // the next frame finds persistence empty and only the one after triggers.
    write_set(changed(hit, regs('{REG_PERSIST, persist(2, 2)})));
    ctrl(CTRL_APPLY);
    void'(send_frame(scene(c, 7), traffic()));
    settle();
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 4);
    ctrl(CTRL_INJECT);
    wait_inject(400000);
    cut = back_to_back(300);
    cut.short_line = tile + 3;
    cut.short_beat = 2;
    void'(send_frame(scene(c, 0), cut));
    previous = triggers_expected();
    void'(send_frame(scene(c, 1), back_to_back(300)));
    settle();
    check(triggers_expected() == previous, "first frame after a discarded clear-persistence frame expected to trigger");
    void'(send_frame(scene(c, 2), traffic()));
    settle();
    check(triggers_expected() == previous + 1,
          "second frame after the discarded clear frame not expected to trigger");
    closing_checks();
  endtask

endclass

class hbd_spec_pixel_hook extends hbd_record_hook;
  int unsigned frame;
  int kind = SPEC_PIXEL_PLAIN;
  string what = "";
  int records;

  virtual function void seen(record_t r);
    int area_sat;
    int peak;
    int unsigned fflags;
    int unsigned empty_flags;

    if (!r.okay || hbd_tests_spec::rec_type(r) != 1 || r.w[1] != frame) return;
    records++;
    area_sat = int'(r.w[16+15]);
    peak = int'(r.w[16+16]);
    fflags = r.w[6];
    if (kind == SPEC_PIXEL_NO_SAT) `CHECK(area_sat == 0, ("%s: AREA_SAT %0d", what, area_sat))
    if (kind == SPEC_PIXEL_ALL_SAT || kind == SPEC_PIXEL_EMPTY)
      `CHECK(area_sat == 1 << 22, ("%s: AREA_SAT %0d, one expected", what, area_sat))
    if (kind == SPEC_PIXEL_EMPTY) begin
      empty_flags = 32'h01EE_3FFF;  // slots 0 to 13, 17 to 19 and 21 to 24
      `CHECK((fflags & ~(32'd1 << 20)) == empty_flags && peak == 0 && r.w[16+14] == 0,
             ("%s: FFLAGS 0x%08x, PEAK %0d, AREA_B %0d", what, fflags, peak, int'(r.w[16+14])))
    end
  endfunction
endclass

class hbd_spec_inject_hook extends hbd_record_hook;
  longint unsigned frame_records;
  longint unsigned tile_records;
  int unsigned injected_model;

  virtual function void seen(record_t r);
    if (!r.okay || !(hbd_tests_spec::rec_flags(r) & 1)) return;
    if (injected_model == 0) injected_model = r.w[4];
    if (hbd_tests_spec::rec_type(r) == 2) frame_records++;
    if (hbd_tests_spec::rec_type(r) == 1) tile_records++;
  endfunction
endclass
