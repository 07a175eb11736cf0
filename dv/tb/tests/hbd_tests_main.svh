typedef class hbd_main_corner_hook;
typedef class hbd_main_stump_hook;
typedef class hbd_main_quiet_hook;

class hbd_tests_main;

  // MEMORY MAP OF THE TESTS
  localparam int unsigned IMAGE_A    = 32'h0010_0000;
  localparam int unsigned IMAGE_B    = 32'h0018_0000;
  localparam int unsigned IMAGE_C    = 32'h0020_0000;
  localparam int unsigned INJECT     = 32'h0040_0000;
  localparam int unsigned RING       = 32'h0080_0000;
  localparam int unsigned RING_SLOTS = 1024;

  // SHADOWED SET OPTIONS
  typedef struct {
    int rmode;
    int k;
    int n;
    int twidth;
    longint tile_log2;  // overrides of the case's geometry, -1 keeps it
    longint tiles_x;
    longint tiles_y;
    longint grid_x0;
    longint grid_y0;
    longint width;
    longint height;
    longint bright_thr;
    bit all_hit;        // class thresholds at the most negative value
  } set_opts_t;

  longint unsigned rate_start_edge;

  function set_opts_t set_opts();
    set_opts_t o;
    o.rmode = 2;
    o.k = 1;
    o.n = 1;
    o.twidth = 4;
    o.tile_log2 = -1;
    o.tiles_x = -1;
    o.tiles_y = -1;
    o.grid_x0 = -1;
    o.grid_y0 = -1;
    o.width = -1;
    o.height = -1;
    o.bright_thr = -1;
    o.all_hit = 0;
    return o;
  endfunction

  function int unsigned all_irqs();
    return (32'd1 << IRQ_W) - 1;
  endfunction

  // BRING-UP
  task bring_up(int unsigned ring_slots = RING_SLOTS, longint unsigned reader_period = 300);
    longint unsigned ts0 = 64'h0000_0002_0000_1000;
    longint unsigned loaded;
    longint unsigned at;
    longint unsigned ts;
    longint unsigned want;
    int unsigned lo;
    int unsigned hi;

    rd(REG_ID);
    rd(REG_BUILD0);
    rd(REG_BUILD1);
    wr(REG_TS_LOAD_LO, ts0[31:0]);
    wr(REG_TS_LOAD_HI, ts0[63:32]);
    ctrl(CTRL_TS_LOAD);
    loaded = last_access_edge();

    // The counter holds ts0 in the cycle after the write edge and counts
    // every cycle, so a read returns its access cycle's value or the one before.
    rd_value(REG_TS_LO, lo);
    at = last_access_edge();
    rd_value(REG_TS_HI, hi);
    ts = {hi, lo};
    want = ts0 + (at - 1 - loaded);
    `CHECK(ts == want || ts + 1 == want,
           ("timestamp 0x%016x read at edge %0d, expected 0x%016x", ts, at, want))
    wr(REG_IRQ_ENABLE, all_irqs());
    if (ring_slots != 0) begin
      ring_setup(RING, ring_slots);
      ring_reader(reader_period);
    end
  endtask

  // MODEL STORE
  // Polls STATUS the way software does and tells the model when LOAD_BUSY fell.
  task wait_load(longint unsigned timeout = 400000);
    longint unsigned start = now();
    int unsigned status;

    wait_cycles(16);
    forever begin
      rd_raw(REG_STATUS, status);
      if (!status[STAT_LOAD_BUSY]) break;
      if (now() - start > timeout) begin
        `CHECK(0, ("load still busy after %0d cycles", timeout))
        return;
      end
      wait_cycles(32);
    end
    hbd_ref_load_done(model(), last_access_edge());
    rd(REG_STATUS);
    rd(REG_LOAD_STATUS);
  endtask

  task start_load(int unsigned addr, bytes_t image, int unsigned len = 0);
    mem_put(addr, image);
    wr(REG_MODEL_ADDR, addr);
    wr(REG_MODEL_LEN, len != 0 ? len : image.size());
    ctrl(CTRL_LOAD);
  endtask

  task load(int unsigned addr, bytes_t image, int unsigned len = 0);
    start_load(addr, image, len);
    wait_load();
  endtask

  // Polls STATUS until INJ_ACTIVE falls and tells the model.
  task wait_inject(longint unsigned timeout = 2000000);
    longint unsigned start = now();
    int unsigned status;

    wait_cycles(16);
    forever begin
      rd_value(REG_STATUS, status);
      if (!status[STAT_INJ_ACTIVE]) break;
      if (now() - start > timeout) begin
        `CHECK(0, ("injection still active after %0d cycles", timeout))
        return;
      end
      wait_cycles(64);
    end
    hbd_ref_inject_done(model(), last_access_edge());
    rd(REG_STATUS);
    rd(REG_INJ_STATUS);
  endtask

  // SHADOWED SET
  function longint pick(longint override_value, longint value);
    return override_value >= 0 ? override_value : value;
  endfunction

  task write_set(hbd_case c, hbd_ensemble e, set_opts_t o);
    int unsigned thr;

    wr(REG_FRAME_W, pick(o.width, c.width));
    wr(REG_FRAME_H, pick(o.height, c.height));
    wr(REG_TILE_LOG2, pick(o.tile_log2, c.value("tile_log2")));
    wr(REG_GRID_X0, pick(o.grid_x0, c.value("grid_x0")));
    wr(REG_GRID_Y0, pick(o.grid_y0, c.value("grid_y0")));
    wr(REG_TILES_X, pick(o.tiles_x, c.value("tiles_x")));
    wr(REG_TILES_Y, pick(o.tiles_y, c.value("tiles_y")));
    wr(REG_PEDESTAL, c.value("pedestal"));
    wr(REG_SAT_LEVEL, c.value("sat_level"));
    wr(REG_BRIGHT_THR, pick(o.bright_thr, c.value("bright_thr")));
    for (int i = 0; i < 4; i++) begin
      thr = e != null ? e.thr[i] : RST_CLASS_THR;
      wr(REG_CLASS_THR0 + 4 * i, o.all_hit ? 32'h8000_0000 : thr);
    end
    wr(REG_PERSIST, o.k << PERSIST_K_LSB | o.n << PERSIST_N_LSB);
    wr(REG_RECORD_MODE, o.rmode);
    wr(REG_TRIG_WIDTH, o.twidth);
  endtask

  // CLOSING CHECKS
  task final_registers();
    int unsigned regs[16] = '{
        REG_ID, REG_BUILD0, REG_BUILD1, REG_STATUS,
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LOAD_STATUS, REG_INJ_STATUS,
        REG_FRAME_NUM, REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_BASE,
        REG_RING_SIZE, REG_RING_WR, REG_RING_RD, REG_REC_INFLIGHT};
    int unsigned status;
    int unsigned enable;

    foreach (regs[i]) rd(regs[i]);
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) rd(a);
    for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) rd(a + REG_LIVE_OFS);

    // irq_o follows IRQ_STATUS & IRQ_ENABLE and drops once the status is cleared
    rd_value(REG_IRQ_STATUS, status);
    rd_value(REG_IRQ_ENABLE, enable);
    `CHECK(irq_level() == ((status & enable) != 0),
           ("irq_o %0d with IRQ_STATUS 0x%04x, IRQ_ENABLE 0x%04x", irq_level(), status, enable))
    wr(REG_IRQ_STATUS, status);
    wait_cycles(4);
    rd_value(REG_IRQ_STATUS, status);
    wait_cycles(2);
    `CHECK(irq_level() == ((status & enable) != 0),
           ("irq_o %0d after clearing, IRQ_STATUS 0x%04x", irq_level(), status))
  endtask

  // Runs the stream, the pipeline and the recorder dry, then compares every
  // register the model predicts.
  task finish(longint unsigned drain_timeout = 400000);
    wait_stream();
    wait_cycles(build.latency + 300);
    drain(drain_timeout);
    wait_cycles(600);
    ring_reader_stop();
    wait_cycles(400);
    final_registers();
    `CHECK(triggers_seen() == triggers_expected(),
           ("trigger_o rose %0d times, the model expected %0d", triggers_seen(), triggers_expected()))
    `CHECK(tready_low_cycles() == 0, ("tready was low in %0d cycles", tready_low_cycles()))
    info($sformatf("records checked %0d, read from the ring %0d, triggers %0d, beats %0d",
                   records_checked(), ring_records_read(), triggers_seen(), beats_transferred()));
  endtask

  // STREAM HELPERS
  function stream_opts_t traffic(real p_idle = 0.05);
    stream_opts_t o = stream_opts();
    o.p_idle = p_idle;
    o.line_gap = rand_range(0, 6);
    o.after = rand_range(20, 400);
    return o;
  endfunction

  function stream_opts_t back_to_back(int idle = 1);
    stream_opts_t o = stream_opts();
    o.after = idle;
    return o;
  endfunction

  task wait_started(int tag);
    bit ok;
    `WAIT_FOR(ok, frame_number(tag) != 0, 20000000, "a frame to start")
  endtask

  task wait_ended(int tag);
    bit ok;
    `WAIT_FOR(ok, stream_idle() || last_beat_edge(tag) != 0, 20000000, "a frame to end")
  endtask

  function bit small_build();
    return build.tile_max == 64;
  endfunction

  function string case_name(string suffix);
    string prefix;
    if (small_build()) prefix = "top_small_";
    else if (build.tile_max == 256) prefix = "top_middle_";
    else if (build.tile_max == 1024) prefix = "top_large_";
    else prefix = "top_default_";
    return {prefix, suffix};
  endfunction

  function int frame_index(hbd_case c, string kind);
    foreach (c.frame_kind[i]) if (c.frame_kind[i] == kind) return i;
    `CHECK(0, ("case %s has no %s frame", c.name, kind))
    return 0;
  endfunction

  function int scene_frames(hbd_case c);
    int n = 0;
    foreach (c.frame_kind[i]) n += c.frame_kind[i] == "scene";
    return n;
  endfunction

  function hbd_frame scene(hbd_case c, int i);
    return c.frames[i % scene_frames(c)];
  endfunction

  function beats_t frame_beats(hbd_frame f, int lines = -1);
    beats_t beats;
    beat_t x;
    int h = lines < 0 ? f.h : lines;
    for (int y = 0; y < h; y++) begin
      for (int b = 0; b < f.w / 4; b++) begin
        x.data = 0;
        for (int k = 0; k < 4; k++) x.data |= 64'(f.pix[y * f.w + 4 * b + k]) << (16 * k);
        x.user = y == 0 && b == 0;
        x.last = b == f.w / 4 - 1;
        beats.push_back(x);
      end
    end
    return beats;
  endfunction

  task start_case(hbd_case c, hbd_ensemble e, int unsigned image, set_opts_t o);
    load(image, e.image);
    write_set(c, e, o);
    wr(REG_CTRL, 32'd1 << CTRL_APPLY | 32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
  endtask

  task set_injection(hbd_case c);
    mem_put(INJECT, c.inject);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, c.inj_frames);
    wr(REG_INJ_TILES, c.inj_tiles);
  endtask

  // RECORD FIELDS
  static function int rec_type(record_t r);
    return r.w[0] & 32'hFF;
  endfunction

  static function int rec_tile(record_t r);
    return (r.w[0] >> 16) & 32'h3F;
  endfunction

  static function int unsigned rec_flags(record_t r);
    return (r.w[0] >> 8) & 32'hFF;
  endfunction

  static function int rec_feature(record_t r, int slot);
    return int'(r.w[16 + slot]);
  endfunction

  // SMOKE
  task smoke();
    hbd_case c = load_case(case_name("main256"));

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic(0.0)));
    void'(send_frame(c.frames[1], traffic(0.0)));
    finish();
  endtask

  // MAIN PATH
  // Each case of the list in turn: a model loaded and swapped in with the
  // case's set, its frames streamed with gaps under bus backpressure, and a
  // second model loaded during traffic and swapped in halfway through.
  task main_path(string names[$], bit enforce);
    int unsigned images[2] = '{IMAGE_A, IMAGE_B};
    int slot = 0;
    hbd_case c;
    hbd_feature_chain chain;
    hbd_ensemble second;
    int n;
    int swap_at;
    int previous;
    int tiles;
    reals_t dbl;

    bring_up();
    bus(bus_config());

    foreach (names[i]) begin
      c = load_case(names[i]);
      chain = new();
      foreach (c.ens[k]) onnx_register(c.ens[k]);
      start_case(c, c.ens[0], images[slot], set_opts());
      slot ^= 1;

      n = c.frames.size();
      swap_at = c.ens.size() > 1 ? n / 2 : n;
      previous = 0;
      for (int j = 0; j < n; j++) begin
        if (j == swap_at) begin
          // The second model is loaded while the first half streams and
          // swapped in with its thresholds once the first half's last frame
          // has started.
          second = c.ens[1];
          start_load(images[slot], second.image);
          wait_load();
          slot ^= 1;
          write_set(c, second, set_opts());
          wait_started(previous);
          wr(REG_CTRL, 32'd1 << CTRL_APPLY | 32'd1 << CTRL_SWAP);
        end
        tiles = 0;
        dbl = chain.frame(c, c.frames[j], j == 0, tiles);
        previous = send_frame(c.frames[j], traffic());
        measure_frame(previous, dbl, tiles);
      end
      wait_stream();
      wait_cycles(build.latency + 200);
      chain.free();
    end
    finish();
    report_figures(enforce);
  endtask

  task main();
    if (small_build()) main_path('{case_name("main256"), case_name("main512")}, 0);
    else main_path('{case_name("main256"), case_name("t128"), case_name("t256")}, 0);
  endtask

  // ACCURACY FIGURES
  // Many frames at T = 64 with thresholds drawn from training frames of
  // another seed, so the figures rest on more than a thousand tile-frames.
  task accuracy();
    main_path('{case_name("acc")}, 1);
  endtask

  // The same frames with thresholds drawn from their own features. Many
  // thresholds then sit on a feature value, so only the 1 LSB rule holds.
  task stress();
    main_path('{case_name("stress")}, 0);
  endtask

  // One case named by +case=NAME with its first model, its set and every
  // frame. The escaped name is needed because case is a keyword.
  task \case ();
    hbd_case c = load_case(plusarg("case"));
    hbd_feature_chain chain = new();
    int tiles;
    reals_t dbl;

    bring_up();
    onnx_register(c.ens[0]);
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    foreach (c.frames[j]) begin
      tiles = 0;
      dbl = chain.frame(c, c.frames[j], j == 0, tiles);
      measure_frame(send_frame(c.frames[j], traffic()), dbl, tiles);
    end
    chain.free();
    finish();
    report_figures(0);
  endtask

  // RESET UNDER TRAFFIC
  // Resets in mid-frame with records in flight, during a model load and while
  // a triggering frame is in the pipeline. The block is brought up again after
  // each and checked against the reset model.
  task reset();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    int t1;
    int t5;
    set_opts_t hit;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    t1 = send_frame(c.frames[1], traffic());
    wait_started(t1);
    wait_cycles(rand_range(2000, 9000));
    hbd_tb_env_pkg::reset(12);

    bring_up();
    start_load(IMAGE_B, c.ens[1].image);
    wait_cycles(300);
    hbd_tb_env_pkg::reset(5);

    bring_up();
    hit = set_opts();
    hit.all_hit = 1;
    start_case(c, c.ens[1], IMAGE_B, hit);
    for (int j = 2; j < 5; j++) void'(send_frame(c.frames[j % scenes], traffic()));
    t5 = send_frame(c.frames[5 % scenes], traffic());
    wait_ended(t5);
    wait_cycles(rand_range(50, int'(build.latency) - 20));
    hbd_tb_env_pkg::reset(3);

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    for (int j = 6; j < 9; j++) void'(send_frame(c.frames[j % scenes], traffic()));
    finish();
  endtask

  // CORNER CASES
  task corners();
    hbd_case c = load_case(case_name("main256"));
    hbd_case t = load_case(case_name("thr"));
    int full = (1 << build.pixel_w) - 1;
    longint pedestal = c.value("pedestal");
    longint sat_level = c.value("sat_level");
    int tiles = c.value("tiles_x") * c.value("tiles_y");
    hbd_main_corner_hook corner;
    hbd_main_stump_hook stump_check;
    hbd_ensemble stump;
    int unsigned word;
    int slot;
    int thr;
    int value;
    bytes_t vec;
    int probe[3];
    int unsigned bits;
    int a;
    int b;
    int d;

    bring_up();

    // Empty tile, single bright pixel and a tile at all-ones, checked against
    // the model and against the rules the specification gives for them.
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    corner = new();
    corner.t_empty = send_frame(c.frames[frame_index(c, "empty_tile")], traffic());
    corner.t_single = send_frame(c.frames[frame_index(c, "single_pixel")], traffic());
    corner.t_sat = send_frame(c.frames[frame_index(c, "saturated_tile")], traffic());
    corner.full = full;
    corner.pedestal = pedestal;
    corner.sat_level = sat_level;
    corner.tiles = tiles;
    on_record(corner);
    wait_stream();
    wait_cycles(build.latency + 300);

    // A feature exactly on its threshold goes left. The stump splits on one
    // slot with its threshold taken from one tile's value.
    stump = t.ens[0];
    word = hbd_tb_ens_word(stump.ens, 0);
    slot = word & 32'h1F;
    thr = int'(word << 3) >>> 8;  // bits 28:5, signed
    value = 0;
    for (int i = 0; i < (1 << build.depth); i++) begin
      word = hbd_tb_ens_word(stump.ens, hbd_ref_word_index(build.trees, build.depth, i, 0));
      if (word[15:0] != 0) value = shortint'(word[15:0]);
    end
    stump_check = new();
    stump_check.model_id = stump.model_id;
    stump_check.base = hbd_tb_ens_base(stump.ens, 0);
    stump_check.slot = slot;
    stump_check.thr = thr;
    stump_check.value = value;
    on_record(stump_check);
    onnx_register(stump);
    start_case(t, stump, IMAGE_B, set_opts());
    foreach (t.frames[j]) void'(send_frame(t.frames[j], traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);

    // The same threshold from injected vectors: on it, one LSB below and one above
    vec = new[3 * 128];
    probe = '{thr, thr - 1, thr + 1};
    for (int v = 0; v < 3; v++) begin
      bits = probe[v] & 32'hFF_FFFF;
      for (int k = 0; k < 4; k++) vec[v * 128 + 4 * slot + k] = 8'(bits >> (8 * k));
    end
    mem_put(INJECT, vec);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 3);
    ctrl(CTRL_INJECT);
    wait_inject();
    wait_cycles(600);

    // A swap request on a frame's last beat is taken by the next frame, one on
    // a tuser beat by that frame, and one an edge after the tuser by the next.
    load(IMAGE_C, c.ens[1].image);
    write_set(c, c.ens[0], set_opts());
    ctrl(CTRL_APPLY);
    a = send_frame(c.frames[0], traffic());
    wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, a, c.height - 1, c.width / 4 - 1, 0);
    void'(send_frame(c.frames[1], traffic()));
    wait_stream();
    load(IMAGE_A, c.ens[0].image);
    b = send_frame(c.frames[2], traffic());
    wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, b, 0, 0, 0);
    wait_stream();
    load(IMAGE_C, c.ens[1].image);
    d = send_frame(c.frames[3], traffic());
    wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, d, 0, 0, 1);
    void'(send_frame(c.frames[4], traffic()));
    finish();

    `CHECK(corner.seen_empty == 1 && corner.seen_single == 1 && corner.seen_sat == 1,
           ("corner records seen: empty %0d, single pixel %0d, saturated %0d",
            corner.seen_empty, corner.seen_single, corner.seen_sat))
    `CHECK(stump_check.on_threshold > 0,
           ("no tile record with the feature exactly on the threshold (%0d stump records)",
            stump_check.stump_records))
    info($sformatf("stump records %0d, %0d of them exactly on the threshold",
                   stump_check.stump_records, stump_check.on_threshold));
  endtask

  // AXI4-STREAM GLITCHES
  // Short, long and missing lines, tuser on consecutive beats, tuser held for
  // a line, tuser on a last beat, stray beats and a discard on the last line.
  // A clean frame follows each and must be scored as the model scores it.
  task glitch();
    hbd_case c = load_case(case_name("main256"));
    int beats = c.width / 4;
    stream_opts_t g;
    beats_t run;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(scene(c, 0), traffic()));

    g = traffic();
    g.short_line = 5;
    g.short_beat = 10;
    void'(send_frame(scene(c, 1), g));
    void'(send_frame(scene(c, 2), traffic()));

    g = traffic();
    g.long_line = 100;
    g.long_extra = 3;
    void'(send_frame(scene(c, 3), g));
    void'(send_frame(scene(c, 4), traffic()));

    g = traffic();
    g.lines = 2 * c.height / 3;
    g.after = 5;
    void'(send_frame(scene(c, 5), g));
    void'(send_frame(scene(c, 6), traffic()));

    run = frame_beats(scene(c, 7), 1);
    run = run[0:5];
    foreach (run[i]) run[i].user = 1;
    void'(send_beats(run, back_to_back(0)));
    void'(send_frame(scene(c, 0), traffic()));

    run = frame_beats(scene(c, 1), 1);
    foreach (run[i]) run[i].user = 1;
    void'(send_beats(run, back_to_back(3)));
    void'(send_frame(scene(c, 2), traffic()));

    run = frame_beats(scene(c, 5), 1);
    run = run[0:19];
    run[0].user = 0;
    void'(send_beats(run, back_to_back(9)));
    void'(send_frame(scene(c, 3), traffic()));

    // Discards on the last line come last. A tile whose segment of that line
    // ended before the discard is checked by rules3_discard_edges.
    run = frame_beats(scene(c, 3));
    run[run.size() - 1].user = 1;
    void'(send_beats(run, back_to_back(7)));
    void'(send_frame(scene(c, 4), traffic()));

    g = traffic();
    g.short_line = c.height - 1;
    g.short_beat = beats / 2;
    void'(send_frame(scene(c, 6), g));
    void'(send_frame(scene(c, 7), traffic()));
    void'(send_frame(scene(c, 0), traffic()));
    finish();
  endtask

  // DESIGN REVIEW 1
  // A tile empty in one frame and bright in the next, and quiet frames in
  // which no pixel is bright.
  task review_empty();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int empty = frame_index(c, "empty_tile");
    hbd_main_quiet_hook quiet;
    set_opts_t q;
    int t2;
    int q1;
    int q2;
    int q3;
    int q4;

    bring_up();
    start_case(c, e, IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[empty], traffic()));
    quiet = new();
    quiet.t_after = send_frame(c.frames[1], traffic());
    t2 = send_frame(c.frames[2], traffic());
    on_record(quiet);

    q = set_opts();
    q.bright_thr = 'hFFFF;
    write_set(c, e, q);
    wait_started(t2);
    ctrl(CTRL_APPLY);
    q1 = send_frame(c.frames[3], traffic());
    q2 = send_frame(c.frames[4], traffic());
    q3 = send_frame(c.frames[empty], traffic());
    q4 = send_frame(c.frames[5], traffic());
    wait_started(q1);
    quiet.quiet[frame_number(q1)] = 1;
    wait_started(q2);
    quiet.quiet[frame_number(q2)] = 1;
    wait_started(q3);
    quiet.quiet[frame_number(q3)] = 1;
    write_set(c, e, set_opts());
    wait_started(q4);
    quiet.quiet[frame_number(q4)] = 1;
    ctrl(CTRL_APPLY);
    void'(send_frame(c.frames[6], traffic()));
    void'(send_frame(c.frames[7], traffic()));
    finish();
    `CHECK(quiet.quiet_records > 0 && quiet.after_records == 1,
           ("design review 1 records: %0d quiet, %0d after empty", quiet.quiet_records,
            quiet.after_records))
  endtask

  // DESIGN REVIEW 2
  // Injection requested while a triggering frame is in the pipeline, during
  // back-to-back frames one idle cycle apart, and across k = n = 2.
  task review_inject();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int scenes = scene_frames(c);
    set_opts_t hit;
    int f1;
    int f2;
    int f4;
    int unsigned bad;
    int unsigned inj;

    bring_up();
    hit = set_opts();
    hit.all_hit = 1;
    start_case(c, e, IMAGE_A, hit);
    set_injection(c);

    f1 = send_frame(c.frames[0], traffic());
    wr_at(REG_CTRL, 32'd1 << CTRL_INJECT, f1, c.height - 1, c.width / 4 - 1, 1);
    wait_inject();
    wait_cycles(build.latency + 300);

    f2 = send_frame(c.frames[1], back_to_back(1));
    void'(send_frame(c.frames[2], back_to_back(1)));
    f4 = send_frame(c.frames[3], back_to_back(1));
    wait_started(f2);
    wait_cycles(4000);
    ctrl(CTRL_INJECT);
    wait_inject();
    `CHECK(frame_number(f4) == 0,
           ("the injection ended after the next pixel frame started, so its end was not seen in time"))
    wait_stream();
    wait_cycles(build.latency + 300);

    hit.k = 2;
    hit.n = 2;
    write_set(c, e, hit);
    ctrl(CTRL_APPLY);
    void'(send_frame(c.frames[4 % scenes], traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);
    ctrl(CTRL_INJECT);
    wait_inject();
    void'(send_frame(c.frames[5 % scenes], traffic()));
    void'(send_frame(c.frames[6 % scenes], traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);

    // read error in the second frame's vectors
    bad = INJECT + 128 * (c.inj_tiles + 2) + 32;
    mem_error(bad, 16, 1);
    ctrl(CTRL_INJECT);
    wait_inject();
    mem_error(bad, 16, 0);
    rd_value(REG_INJ_STATUS, inj);
    `CHECK(inj[INJ_ERR_BIT], ("INJ_STATUS 0x%08x after a read error, ERR expected", inj))

    // refused requests with no frames and with too many tiles
    wr(REG_INJ_FRAMES, 0);
    ctrl(CTRL_INJECT);
    wr(REG_INJ_FRAMES, c.inj_frames);
    wr(REG_INJ_TILES, 65);
    ctrl(CTRL_INJECT);
    wait_cycles(8);
    rd(REG_STATUS);
    rd(REG_IRQ_STATUS);
    void'(send_frame(c.frames[7 % scenes], traffic()));
    finish();
  endtask

  // DESIGN REVIEW 3
  // A load command on the tuser beat of a frame with a swap pending, and
  // double-bit and single-bit errors armed through ECC_INJ in each bank
  // around swaps.
  task review_store();
    hbd_case c = load_case(case_name("main256"));
    hbd_case d = load_case(case_name(small_build() ? "main512" : "t128"));
    bytes_t third = d.ens[0].image;
    int f2;
    int f3;
    int unsigned leaf;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(scene(c, 0), traffic()));

    load(IMAGE_B, c.ens[1].image);
    ctrl(CTRL_SWAP);
    mem_put(IMAGE_C, third);
    wr(REG_MODEL_ADDR, IMAGE_C);
    wr(REG_MODEL_LEN, third.size());
    f2 = send_frame(scene(c, 1), back_to_back(1));
    wr_at(REG_CTRL, 32'd1 << CTRL_LOAD, f2, 0, 0, 0);
    wait_load();
    f3 = send_frame(scene(c, 2), traffic());
    wait_started(f3);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 3), traffic()));
    wait_stream();

    // double-bit error in the root word of tree 0, read by every tile
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, 3 << ECC_INJ_A_LSB | 20 << ECC_INJ_B_LSB | 32'd1 << ECC_INJ_ARM |
                    32'd1 << ECC_INJ_DOUBLE);
    rd(REG_ECC_INJ);
    load(IMAGE_A, c.ens[0].image);
    rd(REG_ECC_INJ);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 4), traffic()));
    void'(send_frame(scene(c, 5), back_to_back(1)));
    wait_stream();
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);

    // single-bit error in the other bank, corrected and counted with valid decisions
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, 9 << ECC_INJ_A_LSB | 32'd1 << ECC_INJ_ARM);
    load(IMAGE_B, c.ens[1].image);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 6), traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);

    // double-bit error in a leaf word, then a clean load clears the corrupt bit
    leaf = hbd_ref_word_index(build.trees, build.depth, 0, 0);
    wr(REG_ECC_INJ_WORD, leaf);
    wr(REG_ECC_INJ, 1 << ECC_INJ_A_LSB | 33 << ECC_INJ_B_LSB | 32'd1 << ECC_INJ_ARM |
                    32'd1 << ECC_INJ_DOUBLE);
    load(IMAGE_C, third);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 7), traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);
    load(IMAGE_A, c.ens[0].image);
    rd(REG_STATUS);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 0), traffic()));
    finish();
  endtask

  // SCRUBBER
  // Single-bit errors armed in both banks while the scrubber walks them and
  // frames are scored. A correction never changes a score, so every record is
  // still compared. CNT_ECC_CORR is bounded by the model, because a lane can
  // read a fault before or after the scrubber rewrites it.
  task scrub();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    int unsigned word;
    int unsigned corrected;
    int unsigned uncorrectable;
    int unsigned lo = 0;
    int unsigned hi = 0;

    bring_up();
    wr(REG_ECC_INJ_WORD, 5);
    wr(REG_ECC_INJ, 11 << ECC_INJ_A_LSB | 32'd1 << ECC_INJ_ARM);
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    wr(REG_SCRUB_INT, 16);
    void'(send_frame(c.frames[0], traffic()));
    word = hbd_ref_word_index(build.trees, 2, 1, 3);
    wr(REG_ECC_INJ_WORD, word);
    wr(REG_ECC_INJ, 36 << ECC_INJ_A_LSB | 32'd1 << ECC_INJ_ARM);
    load(IMAGE_B, c.ens[1].image);
    void'(send_frame(c.frames[1], traffic()));
    wait_stream();
    ctrl(CTRL_SWAP);
    for (int j = 2; j < 5; j++) void'(send_frame(c.frames[j % scenes], traffic()));
    wait_stream();
    wr(REG_SCRUB_INT, 1);
    void'(send_frame(c.frames[5 % scenes], traffic()));
    wait_stream();
    wait_scrub_settled();
    finish();
    rd_raw(REG_CNT_ECC_CORR, corrected);
    rd_raw(REG_CNT_ECC_UNCORR, uncorrectable);
    void'(hbd_ref_reg_range(model(), REG_CNT_ECC_CORR, lo, hi));
    info($sformatf("scrub: CNT_ECC_CORR %0d (model range %0d to %0d), CNT_ECC_UNCORR %0d",
                   corrected, lo, hi, uncorrectable));
    `CHECK(corrected > 0 && uncorrectable == 0,
           ("single-bit errors under scrub: %0d corrected, %0d uncorrectable", corrected,
            uncorrectable))
  endtask

  // DESIGN REVIEWS 7 AND 8
  // Back-to-back frames with a geometry apply at the second, an apply taken
  // by a frame that is then discarded and followed by two accepted frames, a
  // HIST_CLR in mid-frame and a refused apply.
  task review_geometry();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    set_opts_t g1 = set_opts();
    set_opts_t g2 = set_opts();
    set_opts_t bad;
    stream_opts_t cut;
    int f1;
    int f2;
    int f3;
    int f7;

    if (small_build()) begin
      g1.tiles_x = 2;
      g1.tiles_y = 2;
      g1.grid_x0 = 64;
      g1.grid_y0 = 128;
    end else begin
      g1.tile_log2 = 7;
      g1.tiles_x = 2;
      g1.tiles_y = 2;
    end
    bring_up();
    start_case(c, e, IMAGE_A, g1);

    f1 = send_frame(scene(c, 0), back_to_back(1));
    f2 = send_frame(scene(c, 1), back_to_back(1));
    f3 = send_frame(scene(c, 2), back_to_back(1));
    wait_started(f1);
    write_set(c, e, g2);
    ctrl(CTRL_APPLY);

    // apply at a discarded frame
    wait_started(f2);
    write_set(c, e, g1);
    wait_started(f3);
    ctrl(CTRL_APPLY);
    cut = traffic();
    cut.short_line = 40;
    cut.short_beat = 2;
    void'(send_frame(scene(c, 3), cut));
    void'(send_frame(scene(c, 4), traffic()));
    void'(send_frame(scene(c, 5), traffic()));
    wait_stream();

    // HIST_CLR in mid-frame
    f7 = send_frame(scene(c, 6), traffic());
    void'(send_frame(scene(c, 7), traffic()));
    void'(send_frame(scene(c, 0), traffic()));
    wr_at(REG_CTRL, 32'd1 << CTRL_HIST_CLR, f7, c.height / 2, 5, 0);
    wait_stream();

    // refused apply with nine tiles across
    bad = g1;
    bad.tiles_x = 9;
    write_set(c, e, bad);
    ctrl(CTRL_APPLY);
    void'(send_frame(scene(c, 1), traffic()));
    finish();
  endtask

  // HISTORY RESET
  // A HIST_CLR ahead of a frame, then the next frame after 1 to 400 idle
  // cycles. Acceptance of the flagged frame ends the pending reset, so only
  // the first frame of each pair carries HIST_RESET.
  task history();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    int gaps[7] = '{1, 2, 4, 8, 16, 64, 400};
    int j = 1;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);
    foreach (gaps[i]) begin
      ctrl(CTRL_HIST_CLR);
      void'(send_frame(c.frames[j % scenes], back_to_back(gaps[i])));
      j++;
      void'(send_frame(c.frames[j % scenes], traffic()));
      j++;
      wait_stream();
      wait_cycles(build.latency + 300);
    end
    finish();
  endtask

  // RECORDER
  // Every tile at T = 64 with 8 tiles across, 50 % wready and slow responses.
  task recorder_t64();
    hbd_case c = load_case(case_name(small_build() ? "main512" : "t64w"));
    bus_cfg_t b = bus_config();
    int unsigned overflow;

    b.aw = 0.5;
    b.w = 0.5;
    b.wr_lat_min = 20;
    b.wr_lat_max = 60;
    bus(b);
    bring_up();
    onnx_register(c.ens[0]);
    start_case(c, c.ens[0], IMAGE_A, set_opts());

    // The first frame carries the history reset and stands apart from the rest.
    void'(send_frame(c.frames[0], back_to_back(2 * int'(build.latency))));
    for (int j = 1; j < c.frames.size(); j++) void'(send_frame(c.frames[j], back_to_back(2)));
    finish();
    rd_value(REG_CNT_REC_OVERFLOW, overflow);
    `CHECK(overflow == 0, ("%0d records dropped as overflow at T = 64, 8 tiles across", overflow))
  endtask

  // Ring overflow while software is away, then a reader that frees slots
  // only while no record is being made.
  task recorder_overflow();
    hbd_case c = load_case(case_name("main256"));
    int unsigned overflow;

    bring_up(0);
    ring_setup(RING, 8);
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[1], traffic()));
    wait_stream();
    wait_cycles(build.latency + 300);
    drain(200000);
    rd_value(REG_CNT_REC_OVERFLOW, overflow);
    `CHECK(overflow > 0, ("ring of 8 slots never overflowed"))
    rd(REG_RING_WR);
    rd(REG_STATUS);
    ring_reader(200);
    wait_cycles(2000);
    void'(send_frame(c.frames[2], traffic()));
    finish();
  endtask

  // Write errors, each failed slot rewritten by the next record
  task recorder_error();
    hbd_case c = load_case(case_name("main256"));
    int faults[5] = '{3, 10, 11, 20, 31};
    int unsigned failed;

    bring_up(32);
    foreach (faults[i]) fail_write(faults[i]);
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[1], traffic()));
    finish();
    rd_value(REG_CNT_REC_FAILED, failed);
    `CHECK(failed == 5, ("five write errors injected"))
  endtask

  // MODEL STORE
  // The cause a failed load must report, in the order the specification checks
  task expect_cause(string what, int cause);
    int unsigned status;
    rd_value(REG_LOAD_STATUS, status);
    `CHECK((status & 32'hF) == cause,
           ("%s: LOAD_STATUS cause %0d, expected %0d", what, status & 32'hF, cause))
  endtask

  // Every broken image, a read error in the header and in the body, a wrong
  // length and a load refused while busy. The live model keeps scoring.
  task store_errors();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    int n = 1;
    bytes_t good;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic()));
    foreach (c.broken_image[kind]) begin
      load(IMAGE_B, c.broken_image[kind]);
      expect_cause({"broken image ", kind}, c.broken_cause[kind]);
      void'(send_frame(c.frames[n % scenes], traffic()));
      n++;
    end

    good = c.ens[1].image;
    load(IMAGE_B, good, good.size() + 16);
    expect_cause("MODEL_LEN 16 bytes long", 4);
    mem_error(IMAGE_B + 16 * 37, 16, 1);
    load(IMAGE_B, good);
    expect_cause("read error on a body beat", 6);
    mem_error(IMAGE_B + 16 * 37, 16, 0);
    mem_error(IMAGE_B, 16, 1);
    load(IMAGE_B, good);
    expect_cause("read error on the first header beat", 6);
    mem_error(IMAGE_B, 16, 0);
    void'(send_frame(c.frames[n % scenes], traffic()));
    n++;

    start_load(IMAGE_B, good);
    wait_cycles(20);
    ctrl(CTRL_LOAD);
    wait_cycles(8);
    expect_cause("load command while a load runs", 7);
    wait_load();
    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[n % scenes], traffic()));
    finish();
  endtask

  // Load and swap with long blanking, then further loads that must complete,
  // and a single-band frame whose tile leaves after the next start of frame
  // with a swap and a load at that start.
  task store_blanking();
    hbd_case c = load_case(case_name("main256"));
    hbd_case d = load_case(case_name(small_build() ? "main512" : "t128"));
    longint t;
    set_opts_t one;
    int f4;
    int f5;

    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(scene(c, 0), traffic()));
    send_idle(30000);
    wait_stream();
    load(IMAGE_B, c.ens[1].image);
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 1), traffic()));
    send_idle(30000);
    wait_stream();
    load(IMAGE_C, d.ens[0].image);

    // One tile at the bottom right makes its token leave after the last beat.
    // It is applied here so that the two frames below carry no history reset.
    t = 1 << c.value("tile_log2");
    one = set_opts();
    one.tiles_x = 1;
    one.tiles_y = 1;
    one.grid_x0 = c.width - t;
    one.grid_y0 = c.height - t;
    write_set(c, c.ens[0], one);
    wr(REG_CTRL, 32'd1 << CTRL_APPLY | 32'd1 << CTRL_SWAP);
    void'(send_frame(scene(c, 2), traffic()));
    void'(send_frame(scene(c, 6), traffic()));
    wait_stream();

    load(IMAGE_B, c.ens[1].image);
    mem_put(IMAGE_A, c.ens[0].image);
    wr(REG_MODEL_ADDR, IMAGE_A);
    wr(REG_MODEL_LEN, c.ens[0].image.size());
    f4 = send_frame(scene(c, 3), back_to_back(1));
    f5 = send_frame(scene(c, 4), back_to_back(1));
    wait_started(f4);
    ctrl(CTRL_SWAP);
    wr_at(REG_CTRL, 32'd1 << CTRL_LOAD, f5, 0, 0, 0);
    wait_load();
    ctrl(CTRL_SWAP);
    void'(send_frame(scene(c, 5), traffic()));
    finish();
  endtask

  // RATE AND LATENCY
  // Frames back to back with no idle cycle, at two sizes and under two
  // models, every one triggering. tready must stay high, every frame must be
  // accepted and every trigger must come on its exact cycle.
  function bit stream_drained(longint unsigned beats0);
    if (rate_start_edge == 0 && beats_transferred() > beats0) rate_start_edge = now();
    return stream_idle();
  endfunction

  task rate();
    hbd_case c = load_case(case_name("main256"));
    hbd_case d = load_case(case_name(small_build() ? "main512" : "t128"));
    int unsigned build1;
    int unsigned latency;
    set_opts_t s;
    set_opts_t s2;
    int frames;
    int last;
    longint unsigned beats0;
    longint unsigned beats;
    longint unsigned cycles;
    int unsigned accepted;
    bit ok;

    rd_value(REG_BUILD1, build1);
    latency = build1 >> 16;
    info($sformatf("FIGURE latency L = %0d cycles (BUILD1)", latency));
    `CHECK(latency == build.latency, ("BUILD1 gives L = %0d, the model %0d", latency, build.latency))

    // The 600-cycle target is the default build's.
    if (build.tile_max == 512) begin
      `CHECK(latency <= 600, ("L = %0d above the 600-cycle target", latency))
    end

    bring_up();
    s = set_opts();
    s.all_hit = 1;
    s.rmode = 1;
    s.twidth = 1;
    start_case(c, c.ens[0], IMAGE_A, s);

    // The first frame carries the history reset and stands apart from the run.
    frames = 1;
    last = send_frame(c.frames[0], back_to_back(2 * int'(build.latency)));
    for (int j = 1; j < 6; j++) begin
      last = send_frame(c.frames[j], back_to_back(0));
      frames++;
    end
    load(IMAGE_B, d.ens[0].image);
    s2 = s;
    s2.twidth = 255;
    s2.width = d.width;
    s2.height = d.height;
    write_set(c, d.ens[0], s2);
    wait_started(last);
    wr(REG_CTRL, 32'd1 << CTRL_APPLY | 32'd1 << CTRL_SWAP);
    foreach (d.frames[j]) begin
      last = send_frame(d.frames[j], back_to_back(0));
      frames++;
    end
    beats0 = beats_transferred();
    rate_start_edge = 0;
    `WAIT_FOR(ok, stream_drained(beats0), 40000000, "the stream")
    beats = beats_transferred() - beats0;
    cycles = last_beat_edge(last) - rate_start_edge + 1;
    info($sformatf("FIGURE sustained input: %0d beats (%0d pixels) in %0d cycles, tready low in %0d cycles",
                   beats, 4 * beats, cycles, tready_low_cycles()));
    finish();
    rd_value(REG_CNT_ACCEPTED, accepted);
    `CHECK(accepted == frames, ("CNT_ACCEPTED %0d after %0d frames at full rate", accepted, frames))
    info($sformatf("FIGURE triggers on their exact cycle e0 + L: %0d of %0d expected, %0d frames",
                   triggers_seen(), triggers_expected(), frames));
  endtask

  // FULL FRAMES
  task full4k();
    if (small_build()) begin
      `CHECK(0, ("the 4096x4096 test runs on the default build"))
      return;
    end
    main_path('{"top_default_4k"}, 0);
  endtask

  // DISPATCH
  function longint unsigned budget(string name);
    case (name)
      "smoke": return 2000000;
      "main": return 12000000;
      "accuracy": return 4000000;
      "stress": return 4000000;
      "case": return 100000000;
      "reset": return 3000000;
      "corners": return 3000000;
      "glitch": return 3000000;
      "review_empty": return 3000000;
      "review_inject": return 3000000;
      "review_store": return 4000000;
      "review_geometry": return 4000000;
      "history": return 4000000;
      "scrub": return 3000000;
      "recorder_t64": return 3000000;
      "recorder_overflow": return 2000000;
      "recorder_error": return 2000000;
      "store_errors": return 4000000;
      "store_blanking": return 3000000;
      "rate": return 4000000;
      "full4k": return 20000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "smoke": smoke();
      "main": main();
      "accuracy": accuracy();
      "stress": stress();
      "case": \case ();
      "reset": reset();
      "corners": corners();
      "glitch": glitch();
      "review_empty": review_empty();
      "review_inject": review_inject();
      "review_store": review_store();
      "review_geometry": review_geometry();
      "history": history();
      "scrub": scrub();
      "recorder_t64": recorder_t64();
      "recorder_overflow": recorder_overflow();
      "recorder_error": recorder_error();
      "store_errors": store_errors();
      "store_blanking": store_blanking();
      "rate": rate();
      "full4k": full4k();
      default: ;
    endcase
  endtask

endclass

// RECORD HOOKS
// Empty tile, single bright pixel and saturated tile of the corner test
class hbd_main_corner_hook extends hbd_record_hook;
  int t_empty;
  int t_single;
  int t_sat;
  int full;
  int tiles;
  longint pedestal;
  longint sat_level;
  int seen_empty;
  int seen_single;
  int seen_sat;

  virtual function void seen(record_t r);
    int unsigned fflags;

    if (hbd_tests_main::rec_type(r) != 1 || !r.okay) return;
    fflags = r.w[6];
    if (r.w[1] == frame_number(t_empty) && hbd_tests_main::rec_tile(r) == 0) begin
      seen_empty++;
      `CHECK((fflags & 32'h7F) == 32'h7F && hbd_tests_main::rec_feature(r, 0) == -(1 << 23),
             ("empty tile: slots 0 to 6 take their defaults (flags 0x%08x, LOGFLUX_A %0d)", fflags,
              hbd_tests_main::rec_feature(r, 0)))
    end
    if (r.w[1] == frame_number(t_single) &&
        hbd_tests_main::rec_tile(r) == (tiles - 1 < 1 ? tiles - 1 : 1)) begin
      seen_single++;
      `CHECK(hbd_tests_main::rec_feature(r, 3) == 0 && hbd_tests_main::rec_feature(r, 4) == 0 &&
             hbd_tests_main::rec_feature(r, 5) == 0,
             ("single pixel: VARX_A, VARY_A, COV_A are %0d %0d %0d", hbd_tests_main::rec_feature(r, 3),
              hbd_tests_main::rec_feature(r, 4), hbd_tests_main::rec_feature(r, 5)))
      `CHECK(hbd_tests_main::rec_feature(r, 10) == 0 && hbd_tests_main::rec_feature(r, 11) == 0 &&
             hbd_tests_main::rec_feature(r, 12) == 0 && fflags[13],
             ("single bright pixel: VARX_B, VARY_B, COV_B are %0d %0d %0d, ELONG_B flag %0d",
              hbd_tests_main::rec_feature(r, 10), hbd_tests_main::rec_feature(r, 11),
              hbd_tests_main::rec_feature(r, 12), fflags[13]))
    end
    if (r.w[1] == frame_number(t_sat) &&
        hbd_tests_main::rec_tile(r) == (tiles - 1 < 2 ? tiles - 1 : 2)) begin
      seen_sat++;
      `CHECK(hbd_tests_main::rec_feature(r, 16) == full - pedestal,
             ("saturated tile: PEAK %0d, expected %0d", hbd_tests_main::rec_feature(r, 16),
              full - pedestal))
      `CHECK(hbd_tests_main::rec_feature(r, 15) == (full >= sat_level ? (1 << 22) : 0),
             ("saturated tile: AREA_SAT %0d", hbd_tests_main::rec_feature(r, 15)))
      `CHECK(hbd_tests_main::rec_feature(r, 5) == 0 && hbd_tests_main::rec_feature(r, 6) == 0 &&
             !fflags[6],
             ("flat tile: COV_A %0d and ELONG_A %0d computed as zero",
              hbd_tests_main::rec_feature(r, 5), hbd_tests_main::rec_feature(r, 6)))
    end
  endfunction
endclass

// Scores of the threshold stump, tile records of its own model only
class hbd_main_stump_hook extends hbd_record_hook;
  int unsigned model_id;
  int base;
  int slot;
  int thr;
  int value;
  longint unsigned on_threshold;
  longint unsigned stump_records;

  virtual function void seen(record_t r);
    int feature;
    int score0;
    int want;

    if (hbd_tests_main::rec_type(r) != 1 || !r.okay || r.w[4] != model_id) return;
    if ((hbd_tests_main::rec_flags(r) & 32'h42) != 0) return;
    feature = hbd_tests_main::rec_feature(r, slot);
    score0 = int'(r.w[8]);
    want = base + (feature > thr ? value : 0);
    stump_records++;
    if (feature == thr) on_threshold++;
    `CHECK(score0 == want,
           ("stump on slot %0d threshold %0d: feature %0d gives score %0d, expected %0d", slot, thr,
            feature, score0, want))
  endfunction
endclass

// Bright-set defaults of quiet frames and the temporal flags after an empty tile
class hbd_main_quiet_hook extends hbd_record_hook;
  bit quiet[int unsigned];
  int t_after;
  longint unsigned quiet_records;
  longint unsigned after_records;

  virtual function void seen(record_t r);
    int unsigned fflags;

    if (hbd_tests_main::rec_type(r) != 1 || !r.okay) return;
    fflags = r.w[6];
    if (quiet.exists(r.w[1])) begin
      quiet_records++;
      // every bright-set slot and the bright offsets take their defaults
      `CHECK((fflags & 32'h0182_3F80) == 32'h0182_3F80,
             ("quiet frame %0d tile %0d: bright-set flags 0x%08x", r.w[1], hbd_tests_main::rec_tile(r),
              fflags))
    end
    if (r.w[1] == frame_number(t_after) && hbd_tests_main::rec_tile(r) == 0) begin
      after_records++;
      // The previous entry is empty, so DLOGFLUX, DCX and DCY take their
      // defaults while DLOGMIN and DPEAK are computed.
      `CHECK(fflags[18] && fflags[21] && fflags[22] && !fflags[19] && !fflags[20],
             ("tile bright after empty: temporal flags 0x%08x", fflags))
    end
  endfunction
endclass
