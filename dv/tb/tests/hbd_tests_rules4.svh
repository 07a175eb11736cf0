typedef class hbd_rules4_tile;

// RECORD HOOKS
class hbd_rules4_hook extends hbd_record_hook;
  static function int rec_type(record_t r);
    return int'(r.w[0] & 32'hFF);
  endfunction

  static function int rec_tile(record_t r);
    return int'((r.w[0] >> 16) & 32'h3F);
  endfunction

  static function int unsigned rec_flags(record_t r);
    return (r.w[0] >> 8) & 32'hFF;
  endfunction
endclass

// Scores and features of injected tile records, set against values worked
// out in the test from the tree words and the vectors
class hbd_rules4_scores extends hbd_rules4_hook;
  hbd_rules4_tile want[longint unsigned];
  int checked;
  int unknown;

  function void expect_tile(int unsigned model_id, int tile, hbd_rules4_tile t);
    want[{32'(model_id), 32'(tile)}] = t;
  endfunction

  virtual function void seen(record_t r);
    hbd_rules4_tile t;
    longint unsigned key;
    bit same;
    if (!r.okay || rec_type(r) != 1 || (rec_flags(r) & 1) == 0) return;
    key = {r.w[4], 32'(rec_tile(r))};
    if (!want.exists(key)) begin
      unknown++;
      return;
    end
    t = want[key];
    checked++;
    same = 1'b1;
    for (int c = 0; c < 4; c++) same = same && longint'(int'(r.w[8 + c])) == t.score[c];
    `CHECK(same, ("model 0x%0x tile %0d: scores %0d %0d %0d %0d, expected %0d %0d %0d %0d", r.w[4], rec_tile(r),
                  int'(r.w[8]), int'(r.w[9]), int'(r.w[10]), int'(r.w[11]), t.score[0], t.score[1], t.score[2],
                  t.score[3]))
    same = 1'b1;
    for (int i = 0; i < 32; i++) same = same && int'(r.w[16 + i]) == t.feat[i];
    `CHECK(same, ("model 0x%0x tile %0d: features differ from the injected vector sign-extended from bit 23",
                  r.w[4], rec_tile(r)))
    if (t.cls >= 0)
      `CHECK(int'((r.w[0] >> 24) & 3) == t.cls, ("model 0x%0x tile %0d: winner class %0d, %0d expected", r.w[4],
                                                 rec_tile(r), (r.w[0] >> 24) & 3, t.cls))
  endfunction
endclass

class hbd_rules4_tile;
  longint score[4];
  int feat[32];
  int cls = -1;  // tile winner, -1 when not checked
endclass

// Records of pixel frames by frame number
class hbd_rules4_frames extends hbd_rules4_hook;
  int tiles[int unsigned];
  int frames[int unsigned];
  int unsigned model_id[int unsigned];
  longint unsigned ts[int unsigned];

  virtual function void seen(record_t r);
    int unsigned n;
    if (!r.okay || (rec_flags(r) & 1) != 0) return;
    n = r.w[1];
    if (rec_type(r) == 1) begin
      tiles[n] = tiles.exists(n) ? tiles[n] + 1 : 1;
      return;
    end
    frames[n] = frames.exists(n) ? frames[n] + 1 : 1;
    model_id[n] = r.w[4];
    ts[n] = {r.w[3], r.w[2]};
  endfunction

  function int tiles_of(int unsigned n);
    return tiles.exists(n) ? tiles[n] : 0;
  endfunction

  function int frames_of(int unsigned n);
    return frames.exists(n) ? frames[n] : 0;
  endfunction
endclass

// Records of pixel frames in the order they were written
class hbd_rules4_writes extends hbd_rules4_hook;
  record_t seen_records[$];

  virtual function void seen(record_t r);
    if (r.okay && (rec_flags(r) & 1) == 0) seen_records.push_back(r);
  endfunction
endclass

class hbd_tests_rules4 extends hbd_tests_base;

  // MEMORY MAP
  localparam int unsigned IMAGE_C = 32'h0020_0000;

  // FEATURE RANGE
  localparam int FEAT_MAX = (1 << 23) - 1;
  localparam int FEAT_MIN = -(1 << 23);

  // A read that completes at edge a shows the registers as they were after
  // edge a - 2.
  localparam int READ_LAG = 1;

  typedef struct {
    int mode;
    bit hit;
  } frame_plan_t;

  typedef int vector_t[32];

  function longint unsigned budget(string name);
    case (name)
      "rules4_tree_limits": return 3000000;
      "rules4_timestamp_wrap": return 3000000;
      "rules4_record_mode": return 3000000;
      "rules4_swap_failed_load": return 3000000;
      "rules4_discard_release": return 4000000;
      "rules4_scrub_repeat": return 4000000;
      "rules4_ecc_word_alias": return 4000000;
      "rules4_irq_sources": return 5000000;
      "rules4_reserved_bits": return 3000000;
      "rules4_ring_rd_range": return 3000000;
      "rules4_ring_address_wrap": return 2000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "rules4_tree_limits": rules4_tree_limits();
      "rules4_timestamp_wrap": rules4_timestamp_wrap();
      "rules4_record_mode": rules4_record_mode();
      "rules4_swap_failed_load": rules4_swap_failed_load();
      "rules4_discard_release": rules4_discard_release();
      "rules4_scrub_repeat": rules4_scrub_repeat();
      "rules4_ecc_word_alias": rules4_ecc_word_alias();
      "rules4_irq_sources": rules4_irq_sources();
      "rules4_reserved_bits": rules4_reserved_bits();
      "rules4_ring_rd_range": rules4_ring_rd_range();
      "rules4_ring_address_wrap": rules4_ring_address_wrap();
      default: ;
    endcase
  endtask

  function new();
    timestamp_load = 64'h0000_0009_0004_0000;
  endfunction

  // SOFTWARE STEPS
  function int unsigned bit_of(int index);
    return 32'd1 << index;
  endfunction

  function int bank_state(int unsigned status, int bank);
    return int'((status >> (STAT_BANK0_LSB + 4 * bank)) & 7);
  endfunction

  function longint unsigned body_words();
    return longint'(build.trees) * ((longint'(2) << build.depth) - 1);
  endfunction

  task write_set(hbd_case c, int unsigned thr, int unsigned record_mode);
    wr(REG_FRAME_W, c.width);
    wr(REG_FRAME_H, c.height);
    wr(REG_TILE_LOG2, int'(c.value("tile_log2")));
    wr(REG_GRID_X0, int'(c.value("grid_x0")));
    wr(REG_GRID_Y0, int'(c.value("grid_y0")));
    wr(REG_TILES_X, int'(c.value("tiles_x")));
    wr(REG_TILES_Y, int'(c.value("tiles_y")));
    wr(REG_PEDESTAL, int'(c.value("pedestal")));
    wr(REG_SAT_LEVEL, int'(c.value("sat_level")));
    wr(REG_BRIGHT_THR, int'(c.value("bright_thr")));
    for (int unsigned i = 0; i < 4; i++) wr(REG_CLASS_THR0 + 4 * i, thr);
    wr(REG_PERSIST, (1 << PERSIST_K_LSB) | (1 << PERSIST_N_LSB));
    wr(REG_RECORD_MODE, record_mode);
    wr(REG_TRIG_WIDTH, 4);
  endtask

  task start_case(hbd_case c, hbd_ensemble e, int unsigned thr, int unsigned record_mode);
    load(IMAGE_A, e.image);
    write_set(c, thr, record_mode);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
  endtask

  function int tiles_of(hbd_case c);
    return int'(c.value("tiles_x") * c.value("tiles_y"));
  endfunction

  task point_load(int unsigned addr, bytes_t image);
    mem_put(addr, image);
    wr(REG_MODEL_ADDR, addr);
    wr(REG_MODEL_LEN, image.size());
  endtask

  task set_injection(int unsigned addr, int unsigned frames, int unsigned tiles);
    wr(REG_INJ_ADDR, addr);
    wr(REG_INJ_FRAMES, frames);
    wr(REG_INJ_TILES, tiles);
  endtask

  task wait_inject();
    longint unsigned start = now();
    int unsigned status;
    wait_cycles(16);
    forever begin
      rd_raw(REG_STATUS, status);
      if ((status & bit_of(STAT_INJ_ACTIVE)) == 0) break;
      if (now() - start > 2000000) begin
        `CHECK(0, ("injection still active after %0d cycles", now() - start))
        return;
      end
      wait_cycles(64);
    end
    hbd_ref_inject_done(model(), last_access_edge());
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);
    rd(REG_INJ_STATUS);
  endtask

  function beats_t pulse();
    beats_t beats;
    beat_t b;
    b.data = 0;
    b.user = 1;
    b.last = 1;
    beats.push_back(b);
    return beats;
  endfunction

  // A frame start that a short line discards at once
  task frame_pulse();
    void'(send_beats(pulse(), back_to_back(8)));
    wait_stream();
    wait_cycles(16);
  endtask

  task pixel_frame(hbd_frame f, output int unsigned number);
    int tag = send_frame(f, back_to_back(300));
    wait_started(tag);
    number = frame_number(tag);
    settle();
    drain(200000);
  endtask

  task closing_checks();
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                             REG_FRAME_NUM, REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_WR, REG_RING_RD,
                             REG_REC_INFLIGHT};
    closing_sequence(regs, 1);
  endtask

  // VECTORS
  // Bits 31:24 carry a pattern that is never the sign extension of the value.
  static function int unsigned vector_word(int value, int tile, int slot);
    byte unsigned junk = 8'(8'h5A + 8'(7 * tile + slot));
    byte unsigned sign = value < 0 ? 8'hFF : 8'h00;
    if (junk == sign) junk ^= 8'h01;
    return {junk, 24'(value)};
  endfunction

  static function bytes_t vector_bytes(vector_t values[$]);
    bytes_t b = new[128 * values.size()];
    foreach (values[t])
      for (int i = 0; i < 32; i++) put_word(b, 128 * t + 4 * i, vector_word(values[t][i], t, i));
    return b;
  endfunction

  // TREE WORDS AT THEIR LIMITS
  // Injected vectors meet node thresholds at both clamps of the 24-bit field
  // and on either side of 0, of -1, of +-2^22 and of +-100, in slots 0, 1,
  // 24, 25, 30 and 31. Each of 60 stumps adds its own power of two to one of
  // four classes when it goes right, so the scores tell every comparison
  // apart, and a feature equal to its threshold must go left. That model's
  // header gives two classes, so classes 2 and 3 are summed into the record
  // but the tile winner must come from classes 0 and 1. A second model
  // sums a leaf of -32768 or 32767 over every tree on top of a base at the
  // end of its range. The scores are worked out here and compared as well as
  // every record's comparison with the model, and the record's features must
  // be the vectors' low 24 bits sign-extended.
  task rules4_tree_limits();
    hbd_rules_model extremes = new();
    hbd_rules_model stumps = new();
    hbd_rules4_scores seen = new();
    hbd_case c;
    int limits[11] = '{FEAT_MIN, FEAT_MIN + 1, -(1 << 22), -100, -1, 0, 1, 100, 1 << 22, FEAT_MAX - 1, FEAT_MAX};
    int slots[6] = '{0, 1, 24, 25, 30, 31};
    int values[23] = '{FEAT_MIN, FEAT_MIN + 1, FEAT_MIN + 2, -(1 << 22) - 1, -(1 << 22), -(1 << 22) + 1, -101,
                       -100, -99, -2, -1, 0, 1, 2, 99, 100, 101, (1 << 22) - 1, 1 << 22, (1 << 22) + 1,
                       FEAT_MAX - 2, FEAT_MAX - 1, FEAT_MAX};
    int stump_slot[60];
    int stump_threshold[60];
    vector_t vectors[$];
    vector_t v;
    int leaf_right = 1 << (build.depth - 1);
    int unsigned number;
    longint trees = build.trees;
    hbd_rules4_tile t;

    c = load_case(case_name("main256"));
    bring_up();
    on_record(seen);

    // every tree's root on slot 0, leaf 32767 on the left and -32768 on the right
    extremes.id = 32'h7E57_0001;
    extremes.classes = 4;
    extremes.base = '{FEAT_MIN, FEAT_MAX, FEAT_MAX, FEAT_MIN};
    for (int i = 0; i < build.trees; i++) begin
      extremes.node(0, 0, i, 0, 0);
      extremes.leaf(0, i, 32767, 2);
      extremes.leaf(leaf_right, i, -32768, 3);
    end
    vectors.delete();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 32; i++) v[i] = (i * 977 - 5000) * (k == 0 ? -1 : 1);
      v[0] = k == 0 ? -5 : 5;
      vectors.push_back(v);
      t = new;
      t.score = '{FEAT_MIN, FEAT_MAX, FEAT_MAX, FEAT_MIN};
      if (k == 0) t.score[2] += 32767 * trees;
      else t.score[3] -= 32768 * trees;
      t.feat = v;
      seen.expect_tile(extremes.id, k, t);
    end
    load(IMAGE_A, extremes.image());
    wr(REG_RECORD_MODE, 2);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP));
    mem_put(INJECT, vector_bytes(vectors));
    set_injection(INJECT, 1, 2);
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);
    `CHECK(seen.checked == 2, ("%0d of 2 tile records of the leaf-sum model checked", seen.checked))

    // 60 stumps, 15 to a class
    stumps.id = 32'h7E57_0002;
    stumps.classes = 2;
    for (int j = 0; j < 60; j++) begin
      stump_slot[j] = slots[j % 6];
      stump_threshold[j] = limits[j % 11];
      stumps.stump(j, stump_slot[j], stump_threshold[j], 1 << (j % 15), j / 15);
    end
    vectors.delete();
    for (int k = 0; k < 23; k++) begin
      for (int i = 0; i < 32; i++) v[i] = values[(k + 5 * i) % 23];
      vectors.push_back(v);
      t = new;
      t.score = '{0, 0, 0, 0};
      for (int j = 0; j < 60; j++)
        if (v[stump_slot[j]] > stump_threshold[j]) t.score[j / 15] += longint'(1) << (j % 15);
      t.feat = v;
      t.cls = t.score[1] > t.score[0] ? 1 : 0;
      seen.expect_tile(stumps.id, k, t);
    end
    load(IMAGE_B, stumps.image());
    ctrl(CTRL_SWAP);
    mem_put(INJECT, vector_bytes(vectors));
    set_injection(INJECT, 1, 23);
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);
    `CHECK(seen.checked == 25 && seen.unknown == 0,
           ("%0d of 25 injected tile records checked, %0d unexpected", seen.checked, seen.unknown))

    // a pixel frame under the stumps
    pixel_frame(c.frames[0], number);
    closing_checks();
  endtask

  // TIMESTAMP ACROSS 2^64
  // TS_LO and TS_HI are read two cycles after loads of 2^64 - 1 to
  // 2^64 - 4, so the counter wraps in between or just after. Then
  // CTRL.TS_LOAD of 2^64 - 1 lands one edge before the tuser beat of a frame
  // and at its edge, which must give the frame 0 and 2^64 - 1. A load one
  // edge after the beat must leave the frame the running count. A load of
  // 2^64 - 1000 ahead of the next frame makes that frame's timestamp wrap.
  task rules4_timestamp_wrap();
    hbd_case c;
    hbd_rules4_frames watch = new();
    int offsets[3] = '{-1, 0, 1};
    longint unsigned loaded, e, a, want, got, base, base_edge, start;
    int unsigned lo, hi;
    int tag;
    bit ok;

    // No ring reader, so no other access moves the planned reads.
    c = load_case(case_name("main256"));
    bring_up(0);
    ring_setup(RING, RING_SLOTS);
    start_case(c, c.ens[0], NEVER_HIT, 1);
    void'(send_frame(c.frames[0], traffic()));
    settle();
    on_record(watch);

    for (int d = 0; d < 4; d++) begin
      loaded = ~64'(d);
      wr(REG_TS_LOAD_LO, loaded[31:0]);
      wr(REG_TS_LOAD_HI, loaded[63:32]);
      ctrl(CTRL_TS_LOAD);
      e = last_access_edge();
      a = e + 4;
      wait_until(a - 2);
      rd_value(REG_TS_LO, lo);
      `CHECK(last_access_edge() == a, ("TS_LO read completed at edge %0d, %0d planned", last_access_edge(), a))
      rd_value(REG_TS_HI, hi);
      got = {hi, lo};
      want = loaded + (a - 1 - READ_LAG - e);
      `CHECK(got == want, ("timestamp 0x%016x read after a load of 0x%016x, 0x%016x expected", got, loaded, want))
    end

    loaded = ~64'd0;
    wr(REG_TS_LOAD_LO, loaded[31:0]);
    wr(REG_TS_LOAD_HI, loaded[63:32]);
    base = 0;
    base_edge = 0;
    foreach (offsets[i]) begin
      int k = offsets[i];
      tag = send_frame(c.frames[1 + i], back_to_back(300));
      wr_at(REG_CTRL, bit_of(CTRL_TS_LOAD), tag, 0, 0, k);
      e = last_access_edge();
      wait_started(tag);
      start = longint'(e) - longint'(k);
      settle();
      drain(200000);
      // A load after the beat leaves the frame the count of the load before.
      if (k <= 0) want = loaded + (start - e);
      else want = base + (start - base_edge);
      ok = watch.frames.exists(frame_number(tag));
      got = ok ? watch.ts[frame_number(tag)] : 0;
      `CHECK(ok && got == want, ("TS_LOAD %0d edges from a tuser beat: frame timestamp 0x%016x, 0x%016x expected", k,
                                 got, want))
      base = loaded;
      base_edge = e;
    end

    loaded = ~64'd999;
    wr(REG_TS_LOAD_LO, loaded[31:0]);
    wr(REG_TS_LOAD_HI, loaded[63:32]);
    ctrl(CTRL_TS_LOAD);
    e = last_access_edge();
    wait_cycles(1500);
    tag = send_frame(c.frames[4], back_to_back(300));
    wait_started(tag);
    start = last_beat_edge(tag);
    settle();
    drain(200000);
    want = loaded + (start - e);
    got = watch.ts.exists(frame_number(tag)) ? watch.ts[frame_number(tag)] : 64'hDEAD;
    `CHECK(want < 1000 && got == want, ("frame after a load of 2^64 - 1000: timestamp 0x%016x, 0x%016x expected", got,
                                        want))
    closing_checks();
  endtask

  // RECORD MODE OF EACH FRAME
  // Frames follow each other one idle cycle apart, and each applies its own
  // record mode and class thresholds at its start, so the records of a frame
  // are made after the next frame has applied another mode. Every frame must
  // be recorded under its own mode: mode 0 a frame record only when it
  // triggers, mode 1 always, mode 2 also a record for every tile.
  task rules4_record_mode();
    hbd_case c;
    hbd_rules4_frames watch = new();
    frame_plan_t plan[9] = '{'{2, 0}, '{0, 0}, '{2, 1}, '{1, 0}, '{0, 1}, '{2, 0}, '{1, 1}, '{0, 0}, '{2, 1}};
    int tags[9];
    int unsigned number[9];
    int tiles, hits, tiles_want, frames_want;

    c = load_case(case_name("main256"));
    tiles = tiles_of(c);
    bring_up();
    on_record(watch);
    load(IMAGE_A, c.ens[0].image);
    write_set(c, plan[0].hit ? ALWAYS_HIT : NEVER_HIT, plan[0].mode);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
    foreach (plan[i]) tags[i] = send_frame(c.frames[i % 8], back_to_back(1));

    // each frame's set goes in while the frame before it streams
    hits = 0;
    foreach (plan[i]) begin
      wait_started(tags[i]);
      number[i] = frame_number(tags[i]);
      hits += plan[i].hit;
      if (i + 1 < $size(plan)) begin
        for (int unsigned k = 0; k < 4; k++) wr(REG_CLASS_THR0 + 4 * k, plan[i + 1].hit ? ALWAYS_HIT : NEVER_HIT);
        wr(REG_RECORD_MODE, plan[i + 1].mode);
        ctrl(CTRL_APPLY);
        `CHECK(frame_number(tags[i + 1]) == 0, ("frame %0d started before its set was applied", i + 1))
      end
    end
    settle();
    drain(400000);

    foreach (plan[i]) begin
      tiles_want = plan[i].mode == 2 ? tiles : 0;
      frames_want = plan[i].mode != 0 || plan[i].hit ? 1 : 0;
      `CHECK(watch.tiles_of(number[i]) == tiles_want && watch.frames_of(number[i]) == frames_want,
             ("frame %0d (mode %0d, %s): %0d tile and %0d frame records, %0d and %0d expected", number[i],
              plan[i].mode, plan[i].hit ? "hit" : "miss", watch.tiles_of(number[i]), watch.frames_of(number[i]),
              tiles_want, frames_want))
    end
    closing_checks();
    `CHECK(triggers_seen() == hits, ("trigger_o rose %0d times for %0d hitting frames", triggers_seen(), hits))
  endtask

  // PENDING SWAP AND A FAILED LOAD
  // A swap is requested while bank 1 is READY, and before any frame starts
  // a load of an image with a bad CRC makes bank 1 LOADING and then EMPTY.
  // A frame that starts during that load and one after it must keep the
  // LIVE model, the swap must stay pending and IRQ_SWAP clear. A good load
  // into bank 1 then lets the next frame take the swap.
  task rules4_swap_failed_load();
    hbd_case c;
    hbd_ensemble a, b;
    hbd_rules4_frames watch = new();
    bytes_t bad;
    int unsigned status, value, number;
    int tag;

    c = load_case(case_name("main256"));
    a = c.ens[0];
    b = c.ens[1];
    bring_up();
    start_case(c, a, 0, 1);
    void'(send_frame(c.frames[0], traffic()));
    settle();
    on_record(watch);

    load(IMAGE_B, b.image);
    rd_value(REG_STATUS, status);
    `CHECK(bank_state(status, 1) == 2, ("STATUS 0x%08x: bank 1 not READY after its load", status))
    wr(REG_IRQ_STATUS, bit_of(IRQ_SWAP));
    ctrl(CTRL_SWAP);
    bad = b.image;
    bad[bad.size() - 16] ^= 8'h04;
    point_load(IMAGE_C, bad);
    ctrl(CTRL_LOAD);

    // a frame starting while the READY bank is overwritten
    tag = send_frame(c.frames[1], back_to_back(300));
    wait_started(tag);
    number = frame_number(tag);
    rd_raw(REG_STATUS, status);
    `CHECK((status & bit_of(STAT_LOAD_BUSY)) != 0 && bank_state(status, 1) == 1,
           ("STATUS 0x%08x: the load into bank 1 ended before the frame started", status))
    wait_load();
    settle();
    drain(200000);
    rd_value(REG_STATUS, status);
    rd_value(REG_LOAD_STATUS, value);
    `CHECK((value & 32'hF) == 5 && bank_state(status, 1) == 0 && bank_state(status, 0) == 3 &&
           (status & bit_of(STAT_SWAP_PEND)) != 0,
           ("after the failed load: STATUS 0x%08x, LOAD_STATUS 0x%03x, bank 1 EMPTY and the swap pending expected",
            status, value))
    `CHECK(watch.frames_of(number) == 1 && watch.model_id[number] == a.model_id,
           ("frame %0d started during the load: %0d records, model %0d, the LIVE model %0d expected", number,
            watch.frames_of(number), watch.model_id.exists(number) ? watch.model_id[number] : 0, a.model_id))

    // no bank READY, so the swap waits
    pixel_frame(c.frames[2], number);
    rd_value(REG_STATUS, status);
    rd_value(REG_IRQ_STATUS, value);
    `CHECK(watch.frames_of(number) == 1 && watch.model_id[number] == a.model_id,
           ("frame %0d with no READY bank not scored under the LIVE model", number))
    `CHECK((status & bit_of(STAT_SWAP_PEND)) != 0 && (value & bit_of(IRQ_SWAP)) == 0,
           ("with no READY bank: STATUS 0x%08x, IRQ_STATUS 0x%04x, the swap pending and no IRQ_SWAP expected",
            status, value))

    // a good load, taken by the next frame
    load(IMAGE_B, b.image);
    pixel_frame(c.frames[3], number);
    rd_value(REG_STATUS, status);
    rd_value(REG_IRQ_STATUS, value);
    `CHECK(watch.frames_of(number) == 1 && watch.model_id[number] == b.model_id,
           ("frame %0d after the good load not scored under model %0d", number, b.model_id))
    `CHECK((status & bit_of(STAT_SWAP_PEND)) == 0 && (value & bit_of(IRQ_SWAP)) != 0 && bank_state(status, 1) == 3 &&
           bank_state(status, 0) == 0,
           ("after the swap: STATUS 0x%08x, IRQ_STATUS 0x%04x, bank 1 LIVE and bank 0 EMPTY expected", status, value))
    closing_checks();
  endtask

  // Bank state after the frames have drained, then a load into the bank
  // that the swap retired, which must not wait
  task retired_bank_free(string what, int bank, int unsigned addr, bytes_t image);
    int unsigned status, value;
    rd_value(REG_STATUS, status);
    `CHECK(bank_state(status, bank) == 0 && bank_state(status, 1 - bank) == 3,
           ("%s: STATUS 0x%08x, bank %0d EMPTY and bank %0d LIVE expected", what, status, bank, 1 - bank))
    load(addr, image);
    rd_value(REG_LOAD_STATUS, value);
    `CHECK((value & 32'hF) == 0 && ((value >> LOAD_BANK_BIT) & 1) == bank,
           ("%s: LOAD_STATUS 0x%03x after a load into the retired bank %0d", what, value, bank))
  endtask

  // DISCARDED FRAMES RELEASE THEIR BANK
  // A frame holds its bank until it is discarded. Three frames that end
  // discarded hold the bank that a later swap retires: a pixel frame cut by
  // a missing line after three bands were scored, whose tuser beat takes the
  // swap; a pixel frame cut by a short line on line 3 before any tile, with
  // the swap taken by the next frame; and an injected frame aborted by a
  // read error on its third vector. Each time the retired bank must end
  // EMPTY once the frames have drained, and a load into it must run at once.
  task rules4_discard_release();
    hbd_case c;
    hbd_ensemble a, b;
    stream_opts_t o;
    int f, g;
    int unsigned value, number;

    c = load_case(case_name("main256"));
    a = c.ens[0];
    b = c.ens[1];
    bring_up();
    start_case(c, a, 0, 2);
    void'(send_frame(c.frames[0], traffic()));
    settle();

    // missing line after three bands
    load(IMAGE_B, b.image);
    o = back_to_back(1);
    o.lines = 3 * (1 << c.value("tile_log2")) + 8;
    f = send_frame(c.frames[1], o);
    g = send_frame(c.frames[2], back_to_back(300));
    wait_started(f);
    ctrl(CTRL_SWAP);
    `CHECK(frame_number(g) == 0, ("the next frame started before the swap was written"))
    wait_started(g);
    settle();
    drain(200000);
    rd_value(REG_CNT_MISSING, value);
    `CHECK(value == 1, ("CNT_MISSING %0d after the cut frame", value))
    retired_bank_free("missing line", 0, IMAGE_A, a.image);

    // short line before the first band, bank 0 READY and bank 1 LIVE
    o = back_to_back(40);
    o.short_line = 3;
    o.short_beat = 5;
    f = send_frame(c.frames[3], o);
    g = send_frame(c.frames[4], back_to_back(300));
    wait_started(f);
    ctrl(CTRL_SWAP);
    wait_started(g);
    settle();
    drain(200000);
    retired_bank_free("short line", 1, IMAGE_B, b.image);

    // injected frame aborted on its third vector, bank 0 LIVE and bank 1 READY
    mem_put(INJECT, c.inject);
    mem_error(INJECT + 2 * 128 + 48, 16, 1);
    set_injection(INJECT, 1, 4);
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);
    rd_value(REG_INJ_STATUS, value);
    `CHECK(value == 32'h8000_0000, ("INJ_STATUS 0x%08x after the aborted frame, ERR and no frame decided expected",
                                    value))
    mem_error(INJECT + 2 * 128 + 48, 16, 0);
    ctrl(CTRL_SWAP);
    pixel_frame(c.frames[5], number);
    retired_bank_free("aborted injection", 0, IMAGE_A, a.image);

    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[6], traffic()));
    closing_checks();
  endtask

  // Edge whose IRQ_STATUS read first shows ECC_UNCORR, then its W1C
  task next_find(longint unsigned timeout, output longint unsigned at);
    longint unsigned start = now();
    int unsigned value;
    at = 0;
    forever begin
      rd_raw(REG_IRQ_STATUS, value);
      if ((value & bit_of(IRQ_ECC_UNCORR)) != 0) break;
      if (now() - start > timeout) begin
        `CHECK(0, ("no uncorrectable find within %0d cycles", timeout))
        return;
      end
    end
    at = last_access_edge();
    wr(REG_IRQ_STATUS, bit_of(IRQ_ECC_UNCORR));
  endtask

  // UNCORRECTABLE WORD FOUND ON EVERY PASS
  // A double-bit fault is planted in a LIVE bank and the scrubber runs with
  // no traffic. Its word must be found again on every pass: the finds, seen
  // through IRQ_ECC_UNCORR polled every two edges and cleared after each,
  // come W * SCRUB_INT cycles apart while only that bank is scrubbed and
  // 2 * W * SCRUB_INT apart once a clean bank is READY beside it. The first
  // find must fall where the walk from word 0 of bank 0 puts it, and
  // CNT_ECC_UNCORR must count every find.
  task rules4_scrub_repeat();
    hbd_case c;
    longint unsigned words = body_words();
    int unsigned interval = small_build() ? 3 : 1;
    int unsigned word = int'(words / 2) + 3;
    longint unsigned finds[$], written, at, pass, delta, early, late;
    int unsigned value, count;

    c = load_case(case_name("main256"));
    bring_up();
    wr(REG_ECC_INJ_WORD, word);
    wr(REG_ECC_INJ, 3 << ECC_INJ_A_LSB | 20 << ECC_INJ_B_LSB | bit_of(ECC_INJ_ARM) | bit_of(ECC_INJ_DOUBLE));
    load(IMAGE_A, c.ens[0].image);
    write_set(c, 0, 1);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
    frame_pulse();
    rd_value(REG_STATUS, value);
    `CHECK(bank_state(value, 0) == 3 && bank_state(value, 1) == 0, ("STATUS 0x%08x: bank 0 not LIVE alone", value))
    wr(REG_IRQ_STATUS, bit_of(IRQ_ECC_UNCORR));

    // bank 0 alone
    pass = words * interval;
    wr(REG_SCRUB_INT, interval);
    written = last_access_edge();
    for (int k = 0; k < 4; k++) begin
      next_find(3 * pass + 2000, at);
      finds.push_back(at);
    end
    early = written + longint'(word) * interval;
    late = written + longint'(word + 1) * interval + 64 + 3 + READ_LAG;
    `CHECK(finds[0] >= early && finds[0] <= late,
           ("first find seen at edge %0d, between %0d and %0d expected (word %0d, interval %0d)", finds[0], early,
            late, word, interval))
    for (int k = 1; k < 4; k++) begin
      delta = finds[k] - finds[k - 1];
      `CHECK(delta + 3 >= pass && delta <= pass + 3,
             ("finds %0d and %0d of the word %0d cycles apart, %0d expected with one bank scrubbed", k - 1, k, delta,
              pass))
    end
    rd_value(REG_CNT_ECC_UNCORR, count);
    `CHECK(count == 4, ("CNT_ECC_UNCORR %0d after four finds", count))

    // a clean bank 1 joins the walk
    load(IMAGE_B, c.ens[1].image);
    pass = 2 * words * interval;
    next_find(3 * pass + 2000, at);
    finds.delete();
    for (int k = 0; k < 3; k++) begin
      next_find(3 * pass + 2000, at);
      finds.push_back(at);
    end
    for (int k = 1; k < 3; k++) begin
      delta = finds[k] - finds[k - 1];
      `CHECK(delta + 3 >= pass && delta <= pass + 3,
             ("finds %0d and %0d of the word %0d cycles apart, %0d expected with both banks scrubbed", k - 1, k, delta,
              pass))
    end
    rd_value(REG_CNT_ECC_UNCORR, count);
    `CHECK(count == 8, ("CNT_ECC_UNCORR %0d after eight finds", count))
    rd_value(REG_STATUS, value);
    `CHECK((value & bit_of(STAT_CORRUPT0)) != 0 && (value & bit_of(STAT_CORRUPT1)) == 0 && bank_state(value, 0) == 3,
           ("STATUS 0x%08x: bank 0 LIVE and corrupt, bank 1 clean expected", value))

    // retire the bank and stop
    ctrl(CTRL_SWAP);
    frame_pulse();
    wait_cycles(64);
    wr(REG_SCRUB_INT, 0);
    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // ECC_INJ_WORD BEYOND THE IMAGE
  // ECC_INJ_WORD holds 24 bits. A word index with any bit set from the
  // first that the image's W words do not use up to bit 23, or all ones,
  // names no body word, so the fault stays armed through every load. The
  // same fault named at word 3, the root of tree 3, must then be written,
  // and each tile of the next frame corrects it once.
  task rules4_ecc_word_alias();
    hbd_case c;
    hbd_ensemble a, b;
    int unsigned names[$], value, corrected, number;
    int width;

    c = load_case(case_name("main256"));
    a = c.ens[0];
    b = c.ens[1];
    bring_up();
    start_case(c, a, 0, 1);
    void'(send_frame(c.frames[0], traffic()));
    settle();

    width = 0;
    while ((longint'(1) << width) < body_words()) width++;
    for (int k = width; k < 24; k++) names.push_back((32'd1 << k) | 3);
    names.push_back(32'hFF_FFFF);
    wr(REG_ECC_INJ, 5 << ECC_INJ_A_LSB | bit_of(ECC_INJ_ARM));
    foreach (names[i]) begin
      wr(REG_ECC_INJ_WORD, names[i]);
      load(IMAGE_B, b.image);
      rd_value(REG_ECC_INJ, value);
      `CHECK((value & bit_of(ECC_INJ_ARM)) != 0,
             ("ECC_INJ_WORD 0x%06x (%0d body words): the fault was written", names[i], body_words()))
      rd_value(REG_LOAD_STATUS, value);
      `CHECK((value & 32'hF) == 0, ("ECC_INJ_WORD 0x%06x: load failed with cause %0d", names[i], value & 32'hF))
    end

    wr(REG_ECC_INJ_WORD, 3);
    load(IMAGE_B, b.image);
    rd_value(REG_ECC_INJ, value);
    `CHECK((value & bit_of(ECC_INJ_ARM)) == 0, ("fault named at word 3 not written"))
    rd_value(REG_CNT_ECC_CORR, corrected);
    ctrl(CTRL_SWAP);
    pixel_frame(c.frames[1], number);
    rd_value(REG_CNT_ECC_CORR, value);
    `CHECK(value == corrected + tiles_of(c),
           ("CNT_ECC_CORR rose by %0d in a frame of %0d tiles with a fault in the root of tree 3", value - corrected,
            tiles_of(c)))
    closing_checks();
  endtask

  // EVERY INTERRUPT SOURCE
  // Fifteen events raise their IRQ_STATUS bits with IRQ_ENABLE at 0: a
  // triggering frame, its decision and record, a dropped and a failed
  // record, a good and a bad load, a lane correction, a scrubber find that
  // empties a READY bank, a refused apply, a discard, a refused and a
  // finished injection and a swap. TRIG_LATE cannot be raised from the
  // ports. With the status steady, irq_o must follow each bit enabled alone,
  // a W1C must honor its byte strobes and ignore bits 31:16, and irq_o must
  // stay high until the last enabled bit is cleared.
  task rules4_irq_sources();
    hbd_case c;
    hbd_ensemble a, b;
    bytes_t bad;
    int unsigned status, value, expected, left, number;

    c = load_case(case_name("main256"));
    a = c.ens[0];
    b = c.ens[1];
    bring_up(0);
    ring_setup(RING, RING_SLOTS);
    wr(REG_IRQ_ENABLE, 0);

    // load, swap, trigger, decision, record
    start_case(c, a, ALWAYS_HIT, 1);
    pixel_frame(c.frames[0], number);

    // failed load, discard, refused apply
    bad = b.image;
    bad[bad.size() - 16] ^= 8'h10;
    load(IMAGE_B, bad);
    frame_pulse();
    wr(REG_TILES_X, 9);
    ctrl(CTRL_APPLY);
    frame_pulse();
    wr(REG_TILES_X, int'(c.value("tiles_x")));
    ctrl(CTRL_APPLY);
    frame_pulse();

    // refused and finished injection
    wr(REG_INJ_FRAMES, 0);
    ctrl(CTRL_INJECT);
    mem_put(INJECT, c.inject);
    set_injection(INJECT, 1, 2);
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);

    // dropped record, then a failed one
    ring_setup(RING, 1);
    pixel_frame(c.frames[1], number);
    ring_setup(RING, RING_SLOTS);
    fail_write(writes_seen() + 1);
    pixel_frame(c.frames[2], number);
    fail_write_clear();

    // lane correction in the root of tree 0
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, 7 << ECC_INJ_A_LSB | bit_of(ECC_INJ_ARM));
    load(IMAGE_B, b.image);
    ctrl(CTRL_SWAP);
    pixel_frame(c.frames[3], number);

    // scrubber find in the READY bank 0
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, 3 << ECC_INJ_A_LSB | 20 << ECC_INJ_B_LSB | bit_of(ECC_INJ_ARM) | bit_of(ECC_INJ_DOUBLE));
    load(IMAGE_A, a.image);
    wr(REG_SCRUB_INT, 1);
    wait_cycles(4 * body_words() + 2000);
    wait_scrub_settled();
    wr(REG_SCRUB_INT, 0);
    wait_cycles(200);

    rd(REG_IRQ_STATUS);
    rd_value(REG_IRQ_STATUS, status);
    expected = 32'hFFFF & ~bit_of(IRQ_TRIG_LATE);
    `CHECK(status == expected, ("IRQ_STATUS 0x%04x after every event, 0x%04x expected", status, expected))
    rd_value(REG_STATUS, value);
    `CHECK(bank_state(value, 0) == 0 && (value & bit_of(STAT_CORRUPT0)) != 0,
           ("STATUS 0x%08x: bank 0 not emptied by the scrubber", value))

    // each source alone
    `CHECK(!irq_level(), ("irq_o high with IRQ_ENABLE 0"))
    for (int k = 0; k < IRQ_W; k++) begin
      wr(REG_IRQ_ENABLE, bit_of(k));
      wait_cycles(3);
      `CHECK(irq_level() == ((status >> k) & 1), ("irq_o %0d with only bit %0d enabled, IRQ_STATUS 0x%04x",
                                                  irq_level(), k, status))
    end
    wr(REG_IRQ_ENABLE, 32'hFFFF & ~bit_of(IRQ_BANK_LOST));
    wait_cycles(3);
    `CHECK(irq_level(), ("irq_o low with fifteen bits enabled"))

    // W1C byte strobes
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    wr(REG_IRQ_STATUS, 32'hFFFF_0000);
    wr(REG_IRQ_STATUS, 32'h0000_FFFF, 4'h0);
    wr(REG_IRQ_STATUS, 32'h0000_FFFF, 4'hC);
    rd_value(REG_IRQ_STATUS, value);
    `CHECK(value == status, ("IRQ_STATUS 0x%04x after W1C writes that name no bit in their strobes", value))
    wr(REG_IRQ_STATUS, 32'h0000_FFFF, 4'h2);
    rd_value(REG_IRQ_STATUS, value);
    `CHECK(value == (status & 32'h00FF), ("IRQ_STATUS 0x%04x after a W1C of byte 1 alone", value))
    left = value;
    for (int k = 0; k < 8; k++) begin
      wr(REG_IRQ_STATUS, bit_of(k), 4'h1);
      left &= ~bit_of(k);
      wait_cycles(3);
      `CHECK(irq_level() == (left != 0), ("irq_o %0d after clearing bit %0d, 0x%04x left", irq_level(), k, left))
    end
    rd(REG_IRQ_STATUS);
    closing_checks();
  endtask

  // RESERVED BITS OF TREE WORDS
  // The same trained image is loaded with every reserved bit clear and then
  // with bits 31:29 of every node word and 31:18 of every leaf word set,
  // each with its own CRC. The same frames under each must give the same
  // records word for word, apart from the frame number, the timestamp and
  // the bank, and the same triggers. A single-bit fault in bit 31 of a root
  // word of the second image must then be corrected and counted.
  function bytes_t reserved_set(bytes_t image);
    bytes_t out = image;
    longint unsigned nodes = longint'(build.trees) * ((longint'(1) << build.depth) - 1);
    for (longint unsigned i = 0; i < body_words(); i++) begin
      int unsigned at = 64 + 4 * int'(i);
      int unsigned w = {out[at + 3], out[at + 2], out[at + 1], out[at]};
      w |= i < nodes ? 32'hE000_0000 : 32'hFFFC_0000;
      put_word(out, at, w);
    end
    seal(out);
    return out;
  endfunction

  task reserved_run(hbd_case c, hbd_ensemble e, bytes_t image, int unsigned addr, int frames,
                    output int unsigned numbers[$], output longint unsigned triggers);
    int unsigned number;
    longint unsigned earlier = triggers_seen();
    load(addr, image);
    write_set(c, 0, 2);
    for (int unsigned i = 0; i < 4; i++) wr(REG_CLASS_THR0 + 4 * i, e.thr[i]);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
    numbers.delete();
    for (int i = 0; i < frames; i++) begin
      pixel_frame(c.frames[i], number);
      numbers.push_back(number);
    end
    triggers = triggers_seen() - earlier;
  endtask

  function void records_of(hbd_rules4_writes watch, int unsigned number, output record_t list[$]);
    list.delete();
    foreach (watch.seen_records[i])
      if (watch.seen_records[i].w[1] == number) list.push_back(watch.seen_records[i]);
  endfunction

  localparam int FRAMES = 4;

  task rules4_reserved_bits();
    hbd_case c;
    hbd_ensemble e;
    hbd_rules4_writes watch = new();
    bytes_t marked;
    int unsigned clear_numbers[$], marked_numbers[$];
    longint unsigned clear_triggers, marked_triggers;
    record_t clear_list[$], marked_list[$];
    int unsigned corrected, value, number;
    int tiles, hits, differ;

    c = load_case(case_name("main256"));
    e = c.ens[0];
    tiles = tiles_of(c);
    bring_up();
    on_record(watch);
    marked = reserved_set(e.image);
    differ = 0;
    foreach (marked[i]) differ += marked[i] != e.image[i];
    `CHECK(differ > 0 && marked.size() == e.image.size(), ("the image with reserved bits set equals the clean image"))

    reserved_run(c, e, e.image, IMAGE_A, FRAMES, clear_numbers, clear_triggers);
    reserved_run(c, e, marked, IMAGE_B, FRAMES, marked_numbers, marked_triggers);
    rd_value(REG_LOAD_STATUS, value);
    `CHECK((value & 32'hF) == 0, ("load of the image with reserved bits set failed with cause %0d", value & 32'hF))

    hits = 0;
    for (int i = 0; i < FRAMES; i++) begin
      records_of(watch, clear_numbers[i], clear_list);
      records_of(watch, marked_numbers[i], marked_list);
      `CHECK(clear_list.size() == tiles + 1 && marked_list.size() == tiles + 1,
             ("frame %0d of %0d: %0d records with reserved bits clear and %0d with them set, %0d expected", i,
              FRAMES, clear_list.size(), marked_list.size(), tiles + 1))
      if (clear_list.size() != marked_list.size()) continue;
      foreach (clear_list[k]) begin
        record_t a = clear_list[k];
        record_t b = marked_list[k];
        differ = -1;
        for (int w = 0; w < 64 && differ < 0; w++) begin
          int unsigned keep = w == 5 ? ~(32'd1 << 8) : 32'hFFFF_FFFF;
          if (w >= 1 && w <= 3) continue;
          if (((a.w[w] ^ b.w[w]) & keep) != 0) differ = w;
        end
        `CHECK(differ < 0, ("frame %0d record %0d: word %0d is 0x%08x with reserved bits set, 0x%08x with them clear",
                            i, k, differ, differ < 0 ? 0 : b.w[differ], differ < 0 ? 0 : a.w[differ]))
        if ((a.w[0] & 32'hFF) == 1 && ((a.w[0] >> 10) & 1) != 0) hits++;
      end
    end
    `CHECK(marked_triggers == clear_triggers,
           ("trigger_o rose %0d times with reserved bits set and %0d with them clear", marked_triggers,
            clear_triggers))
    info($sformatf("%0d frames compared, %0d hitting tiles and %0d triggers in each run", FRAMES, hits,
                   clear_triggers));

    // a corrected fault in a reserved bit
    rd_value(REG_CNT_ECC_CORR, corrected);
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, 31 << ECC_INJ_A_LSB | 31 << ECC_INJ_B_LSB | bit_of(ECC_INJ_ARM));
    load(IMAGE_A, marked);
    rd_value(REG_ECC_INJ, value);
    `CHECK((value & bit_of(ECC_INJ_ARM)) == 0, ("fault in bit 31 of body word 0 not written"))
    ctrl(CTRL_SWAP);
    pixel_frame(c.frames[FRAMES], number);
    rd_value(REG_CNT_ECC_CORR, value);
    `CHECK(value > corrected, ("CNT_ECC_CORR %0d after a frame over a flipped reserved bit, above %0d expected", value,
                               corrected))
    closing_checks();
  endtask

  // RING_RD AT OR ABOVE RING_SIZE
  // Frames of one band and two tiles make one frame record each, and each
  // runs alone, so no record is buffered when the next is made. The test
  // counts the free slots as RING_RD - RING_WR - 1, plus RING_SIZE when
  // RING_RD is not above RING_WR, and expects a record written to slot
  // RING_WR when that count is above 0 and dropped as overflow otherwise.
  localparam int BAND_W = 128;
  localparam int BAND_H = 64;

  function hbd_frame band(hbd_frame f);
    hbd_frame out = new(BAND_W, BAND_H);
    out.pix = new[BAND_W * BAND_H];
    for (int y = 0; y < BAND_H; y++)
      for (int x = 0; x < BAND_W; x++) out.pix[y * BAND_W + x] = f.pix[y * f.w + x];
    return out;
  endfunction

  task band_set();
    wr(REG_FRAME_W, BAND_W);
    wr(REG_FRAME_H, BAND_H);
    wr(REG_TILE_LOG2, 6);
    wr(REG_GRID_X0, 0);
    wr(REG_GRID_Y0, 0);
    wr(REG_TILES_X, 2);
    wr(REG_TILES_Y, 1);
    wr(REG_RECORD_MODE, 1);
    wr(REG_CTRL, bit_of(CTRL_APPLY));
  endtask

  // One frame with the ring as it stands, checked against the free-slot count
  task ring_frame(hbd_frame f, hbd_rules4_writes watch, int unsigned base, int unsigned size, int unsigned rd,
                  ref int unsigned slot, input string what);
    int unsigned made, written, dropped, value, wrp;
    int free_slots = int'(rd) - int'(slot) - 1 + (rd <= slot ? int'(size) : 0);
    bit kept = size != 0 && free_slots > 0;
    int seen_before = watch.seen_records.size();
    int unsigned number;

    rd_value(REG_CNT_REC_MADE, made);
    rd_value(REG_CNT_REC_WRITTEN, written);
    rd_value(REG_CNT_REC_OVERFLOW, dropped);
    pixel_frame(f, number);
    rd_value(REG_CNT_REC_MADE, value);
    `CHECK(value == made + 1, ("%s: CNT_REC_MADE rose by %0d over one frame, 1 expected", what, value - made))
    rd_value(REG_CNT_REC_WRITTEN, value);
    `CHECK(value == written + kept, ("%s, RING_WR %0d, %0d free: CNT_REC_WRITTEN rose by %0d, %0d expected", what,
                                      slot, free_slots, value - written, kept))
    rd_value(REG_CNT_REC_OVERFLOW, value);
    `CHECK(value == dropped + !kept, ("%s, RING_WR %0d, %0d free: CNT_REC_OVERFLOW rose by %0d, %0d expected", what,
                                       slot, free_slots, value - dropped, !kept))
    `CHECK(watch.seen_records.size() == seen_before + kept,
           ("%s: %0d records written, %0d expected", what, watch.seen_records.size() - seen_before, kept))
    if (kept && watch.seen_records.size() == seen_before + 1) begin
      record_t r = watch.seen_records[seen_before];
      int unsigned want = base + 256 * slot;
      bytes_t stored = mem_get(want, 256);
      bit same = 1'b1;
      `CHECK(r.addr == want && r.w[1] == number,
             ("%s: frame %0d record written at 0x%08x, frame %0d at 0x%08x (slot %0d) expected", what, r.w[1], r.addr,
              number, want, slot))
      for (int i = 0; i < 64; i++) same = same && {stored[4*i+3], stored[4*i+2], stored[4*i+1], stored[4*i]} == r.w[i];
      `CHECK(same, ("%s: memory at 0x%08x does not hold the record written there", what, want))
      slot = (slot + 1) % size;
    end
    rd_value(REG_RING_WR, wrp);
    `CHECK(wrp == slot, ("%s: RING_WR %0d, %0d expected", what, wrp, slot))
    rd_value(REG_RING_RD, value);
    `CHECK(value == rd, ("%s: RING_RD reads %0d, %0d was written", what, value, rd))
  endtask

  task ring_phase(hbd_case c, hbd_rules4_writes watch, int unsigned base, int unsigned size, int unsigned rd,
                  int frames);
    int unsigned slot = 0;
    ring_setup(base, size);
    wr(REG_RING_RD, rd);
    for (int i = 0; i < frames; i++)
      ring_frame(band(c.frames[i % 8]), watch, base, size, rd, slot,
                 $sformatf("RING_SIZE %0d, RING_RD %0d, frame %0d", size, rd, i));
  endtask

  task rules4_ring_rd_range();
    hbd_case c;
    hbd_rules4_writes watch = new();

    c = load_case(case_name("main256"));
    bring_up(0);
    on_record(watch);
    load(IMAGE_A, c.ens[0].image);
    write_set(c, NEVER_HIT, 1);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
    band_set();

    // the plain count, then RING_RD at RING_SIZE and above it
    ring_phase(c, watch, RING, 4, 0, 5);
    ring_phase(c, watch, RING, 4, 4, 5);
    ring_phase(c, watch, RING, 4, 6, 7);
    ring_phase(c, watch, RING, 4, 16'hFFFF, 5);

    // a ring of one slot
    ring_phase(c, watch, RING, 1, 0, 2);
    ring_phase(c, watch, RING, 1, 1, 2);
    ring_phase(c, watch, RING, 1, 2, 3);
    ring_phase(c, watch, RING, 1, 16'hFFFF, 2);
    closing_checks();
  endtask

  // RING ACROSS 2^32
  // A ring of eight slots from 0xFFFFFC00 has four slots below 2^32 and four
  // from address 0. Ten records go round it once and into its first slots
  // again, and each must be written at RING_BASE + 256 * slot modulo 2^32.
  task rules4_ring_address_wrap();
    localparam int unsigned TOP_BASE = 32'hFFFF_FC00;
    hbd_case c;
    hbd_rules4_writes watch = new();
    int unsigned slot = 0;

    c = load_case(case_name("main256"));
    bring_up(0);
    on_record(watch);
    load(IMAGE_A, c.ens[0].image);
    write_set(c, NEVER_HIT, 1);
    wr(REG_CTRL, bit_of(CTRL_APPLY) | bit_of(CTRL_SWAP) | bit_of(CTRL_HIST_CLR));
    band_set();

    ring_setup(TOP_BASE, 8);
    for (int i = 0; i < 7; i++)
      ring_frame(band(c.frames[i % 8]), watch, TOP_BASE, 8, 0, slot, $sformatf("wrapping ring, frame %0d", i));
    wr(REG_RING_RD, 7);
    for (int i = 7; i < 10; i++)
      ring_frame(band(c.frames[i % 8]), watch, TOP_BASE, 8, 7, slot, $sformatf("wrapping ring, frame %0d", i));
    `CHECK(watch.seen_records.size() == 10 && watch.seen_records[4].addr == 0,
           ("%0d records on the wrapping ring, the fifth at 0x%08x, 10 and 0x00000000 expected",
            watch.seen_records.size(), watch.seen_records.size() > 4 ? watch.seen_records[4].addr : 0))

    // the slot at 0xFFFFFF00 and the one after it
    ring_setup(32'hFFFF_FF00, 2);
    wr(REG_RING_RD, 0);
    slot = 0;
    ring_frame(band(c.frames[0]), watch, 32'hFFFF_FF00, 2, 0, slot, "ring at 0xFFFFFF00, frame 0");
    wr(REG_RING_RD, 1);
    ring_frame(band(c.frames[1]), watch, 32'hFFFF_FF00, 2, 1, slot, "ring at 0xFFFFFF00, frame 1");
    `CHECK(watch.seen_records.size() == 12 && watch.seen_records[11].addr == 0,
           ("the record after the slot at 0xFFFFFF00 written at 0x%08x, 0x00000000 expected",
            watch.seen_records[watch.seen_records.size() - 1].addr))
    closing_checks();
  endtask

endclass
