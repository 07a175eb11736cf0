typedef bit hbd_records_keys_t[bit [63:0]];

// Records written with OKAY while the window is open. The hook stays
// registered after its window, so it carries its own state.
class hbd_records_seen_hook extends hbd_record_hook;
  bit open_window = 1;
  hbd_records_keys_t keys;

  // frame number and tile, tile -1 for a frame record
  static function bit [63:0] key(int unsigned number, int tile);
    return {number, 32'(tile)};
  endfunction

  virtual function void seen(record_t r);
    if (open_window && r.okay)
      keys[key(r.w[1], (r.w[0] & 32'hFF) == 1 ? int'((r.w[0] >> 16) & 32'h3F) : -1)] = 1;
  endfunction
endclass

class hbd_tests_records extends hbd_tests_base;

  // WRITE CHANNEL HOLDS
  localparam int BUFFER = 9;  // TILES_X_MAX + 1 records
  localparam int HOLD_AW = 1;
  localparam int HOLD_W = 2;
  localparam int HOLD_B = 4;

  typedef struct {
    int width;
    int height;
    int tile_log2;
    int tiles_x;
    int tiles_y;
  } geometry_t;

  typedef struct {
    int unsigned made;
    int unsigned written;
    int unsigned overflow;
    int unsigned failed;
    int unsigned inflight;
  } counts_t;

  typedef struct {
    int unsigned number;
    int tile;
  } record_key_t;

  typedef struct {
    int frame;  // frame of the window
    int band;   // band whose last beat starts the delay, tiles_y for the frame end
  } point_t;

  typedef hbd_frame frame_list_t[$];

  // HELPERS
  function string case_name(string suffix);
    string prefix;
    case (build.tile_max)
      64: prefix = "top_small_";
      256: prefix = "top_middle_";
      1024: prefix = "top_large_";
      default: prefix = "top_default_";
    endcase
    return {prefix, suffix};
  endfunction

  task wait_load();
    longint unsigned start = now();
    int unsigned status;
    wait_cycles(16);
    rd_raw(REG_STATUS, status);
    while (status & (32'd1 << STAT_LOAD_BUSY)) begin
      if (now() - start > 600000) begin
        check(0, "load still busy after 600000 cycles");
        return;
      end
      wait_cycles(32);
      rd_raw(REG_STATUS, status);
    end
    hbd_ref_load_done(model(), last_access_edge());
    rd(REG_LOAD_STATUS);
  endtask

  function geometry_t geometry(int width, int height, int tile_log2, int tiles_x, int tiles_y);
    geometry_t g;
    g.width = width;
    g.height = height;
    g.tile_log2 = tile_log2;
    g.tiles_x = tiles_x;
    g.tiles_y = tiles_y;
    return g;
  endfunction

  function point_t point(int frame, int band);
    point_t p;
    p.frame = frame;
    p.band = band;
    return p;
  endfunction

  function record_key_t record_key(int unsigned number, int tile);
    record_key_t k;
    k.number = number;
    k.tile = tile;
    return k;
  endfunction

  function bit [63:0] packed_key(record_key_t k);
    return hbd_records_seen_hook::key(k.number, k.tile);
  endfunction

  function bit same_keys(hbd_records_keys_t a, hbd_records_keys_t b);
    if (a.num() != b.num()) return 0;
    foreach (a[k]) if (!b.exists(k)) return 0;
    return 1;
  endfunction

  function frame_list_t listed(hbd_frame first, hbd_frame second = null);
    frame_list_t frames;
    frames.push_back(first);
    if (second != null) frames.push_back(second);
    return frames;
  endfunction

  task write_set(hbd_case c, hbd_ensemble e, geometry_t g, int mode, bit all_hit);
    wr(REG_FRAME_W, g.width);
    wr(REG_FRAME_H, g.height);
    wr(REG_TILE_LOG2, g.tile_log2);
    wr(REG_GRID_X0, 0);
    wr(REG_GRID_Y0, 0);
    wr(REG_TILES_X, g.tiles_x);
    wr(REG_TILES_Y, g.tiles_y);
    wr(REG_PEDESTAL, 32'(c.value("pedestal")));
    wr(REG_SAT_LEVEL, 32'(c.value("sat_level")));
    wr(REG_BRIGHT_THR, 32'(c.value("bright_thr")));
    for (int i = 0; i < 4; i++)
      wr(REG_CLASS_THR0 + 4 * i, all_hit ? 32'h8000_0000 : e.thr[i]);
    wr(REG_PERSIST, 1 << PERSIST_K_LSB | 1 << PERSIST_N_LSB);
    wr(REG_RECORD_MODE, mode);
    wr(REG_TRIG_WIDTH, 4);
  endtask

  task counts(output counts_t n);
    int unsigned inflight;
    rd_raw(REG_CNT_REC_MADE, n.made);
    rd_raw(REG_CNT_REC_WRITTEN, n.written);
    rd_raw(REG_CNT_REC_OVERFLOW, n.overflow);
    rd_raw(REG_CNT_REC_FAILED, n.failed);
    rd_raw(REG_REC_INFLIGHT, inflight);
    n.inflight = inflight & 32'h1F;
  endtask

  function void identity(counts_t n, string when);
    `CHECK(n.made == n.written + n.overflow + n.failed + n.inflight,
           ("%s: CNT_REC_MADE %0d, written %0d + overflow %0d + failed %0d + in flight %0d", when,
            n.made, n.written, n.overflow, n.failed, n.inflight))
  endfunction

  task bring_up(hbd_ensemble e);
    rd(REG_BUILD1);
    wr(REG_IRQ_ENABLE, (32'd1 << IRQ_W) - 1);
    ring_setup(RING, RING_SLOTS);
    ring_reader(300);
    mem_put(IMAGE_A, e.image);
    wr(REG_MODEL_ADDR, IMAGE_A);
    wr(REG_MODEL_LEN, e.image.size());
    ctrl(CTRL_LOAD);
    wait_load();
    onnx_register(e);
  endtask

  // One frame with the channels free, after the windows
  task closing(hbd_case c, int frame);
    counts_t at_start;
    counts_t at_end;
    counts(at_start);
    void'(send_frame(c.frames[frame], stream_opts()));
    wait_stream();
    wait_cycles(build.latency + 300);
    drain(400000);
    ring_reader_stop();
    wait_cycles(400);
    counts(at_end);
    identity(at_end, "after the windows");
    `CHECK(at_end.overflow == at_start.overflow,
           ("%0d records dropped with the write channel free", at_end.overflow - at_start.overflow))
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) rd(a);
    rd(REG_IRQ_STATUS);
    rd(REG_RING_WR);
    rd(REG_REC_INFLIGHT);
  endtask

  // HELD WINDOW
  // The held channels stay held from before the first frame until every record
  // of the window is made. The buffer fills with the first nine records and
  // every later one finds it full, so the expected drops follow from that rule
  // alone, whenever inside the window a record is made. The model applies the
  // same rule and checks every written record and counter as well.
  task held_window(string name, int hold, frame_list_t frames, int mode, int tiles);
    counts_t at_start;
    counts_t held;
    counts_t at_end;
    hbd_records_seen_hook seen;
    record_key_t made[$];
    int tags[$];
    stream_opts_t gap;
    int expect_drop;
    int buffered;
    hbd_records_keys_t expected;

    drain(400000);
    wait_cycles(200);
    counts(at_start);
    identity(at_start, name);
    `CHECK(at_start.inflight == 0, ("%s: %0d records in flight before the hold", name, at_start.inflight))

    seen = new;
    on_record(seen);

    write_hold(hold);
    gap = stream_opts();
    gap.after = 40;
    foreach (frames[i]) tags.push_back(send_frame(frames[i], gap));
    wait_stream();
    wait_cycles(build.latency + 800);

    // Records in making order are the tile records in tile order, then the
    // frame record, frame by frame. Modes 0 and 1 make the frame record only,
    // and mode 0 only for a triggering frame (every frame hits here).
    foreach (tags[j]) begin
      int unsigned number = frame_number(tags[j]);
      if (mode == 2) for (int t = 0; t < tiles; t++) made.push_back(record_key(number, t));
      made.push_back(record_key(number, -1));
    end
    expect_drop = made.size() > BUFFER ? made.size() - BUFFER : 0;

    counts(held);
    `CHECK(held.made - at_start.made == made.size(),
           ("%s: %0d records made under the hold, expected %0d", name, held.made - at_start.made,
            made.size()))
    `CHECK(held.overflow - at_start.overflow == expect_drop,
           ("%s: %0d records dropped as overflow under the hold, expected %0d", name,
            held.overflow - at_start.overflow, expect_drop))
    buffered = made.size() < BUFFER ? made.size() : BUFFER;
    `CHECK(held.inflight == buffered,
           ("%s: REC_INFLIGHT %0d under the hold, expected %0d", name, held.inflight, buffered))
    `CHECK(held.written == at_start.written,
           ("%s: %0d records written while the channel was held", name, held.written - at_start.written))
    identity(held, name);

    write_hold(0);
    drain(400000);
    wait_cycles(200);
    seen.open_window = 0;
    counts(at_end);
    identity(at_end, name);
    `CHECK(at_end.overflow - at_start.overflow == expect_drop,
           ("%s: overflow count rose by %0d in all, expected %0d", name,
            at_end.overflow - at_start.overflow, expect_drop))
    `CHECK(at_end.written - at_start.written + at_end.overflow - at_start.overflow == made.size(),
           ("%s: %0d written and %0d dropped of %0d records made", name,
            at_end.written - at_start.written, at_end.overflow - at_start.overflow, made.size()))

    // the first nine in making order are written, the rest dropped
    for (int i = 0; i < made.size() - expect_drop; i++) expected[packed_key(made[i])] = 1;
    `CHECK(same_keys(seen.keys, expected),
           ("%s: %0d records written from the window, expected the first %0d", name, seen.keys.num(),
            expected.num()))
    foreach (made[i]) begin
      bit kept = expected.exists(packed_key(made[i]));
      if (kept != seen.keys.exists(packed_key(made[i])))
        info($sformatf("%s: frame %0d %s %0d %s", name, made[i].number,
                       made[i].tile < 0 ? "frame record" : "tile", made[i].tile,
                       kept ? "missing" : "written although it should have been dropped"));
    end
    info($sformatf("%s: %0d records made, %0d written, %0d dropped as overflow", name, made.size(),
                   seen.keys.num(), expect_drop));
  endtask

  // RELEASE WINDOW
  // Mode 2 frames at the case's geometry, with no idle cycle inside a frame,
  // so the records of two bands are made a band apart. A hold is engaged and
  // released at a band end plus L plus a margin. By then the block and the
  // model have both made that band's records, and the next band's are far off,
  // so the expected drops do not depend on when inside a band a record is made.
  function longint unsigned beat_of(point_t p, longint unsigned frame_beats,
                                    longint unsigned band_beats, int tiles_y);
    longint unsigned in_frame = p.band >= tiles_y ? frame_beats : band_beats * longint'(p.band + 1);
    return frame_beats * longint'(p.frame) + in_frame;
  endfunction

  function bit at_or_before(int frame, int band, point_t p);
    return frame < p.frame || (frame == p.frame && band <= p.band);
  endfunction

  // 0 made before the hold, 1 under it, 2 after the release
  function int phase_of(int frame, int band, point_t engage_at, point_t release_at);
    if (engage_at.frame >= 0 && at_or_before(frame, band, engage_at)) return 0;
    return at_or_before(frame, band, release_at) ? 1 : 2;
  endfunction

  task release_window(string name, int hold, frame_list_t frames, point_t engage_at, point_t release_at,
                      int tiles_x, int tiles_y, int tile);
    counts_t at_start;
    counts_t engaged;
    counts_t held;
    counts_t at_end;
    hbd_records_seen_hook seen;
    longint unsigned frame_beats;
    longint unsigned band_beats;
    longint unsigned margin;
    longint unsigned beats0;
    longint unsigned at;
    stream_opts_t gap;
    int tags[$];
    bit ok;
    record_key_t made[$];
    hbd_records_keys_t expected;
    int under = 0;
    int dropped = 0;
    int before_release = 0;
    int buffered;

    drain(400000);
    wait_cycles(200);
    counts(at_start);
    identity(at_start, name);

    seen = new;
    on_record(seen);

    frame_beats = longint'(frames[0].w) / 4 * longint'(frames[0].h);
    band_beats = longint'(frames[0].w) / 4 * longint'(tile);
    margin = build.latency + 600;

    beats0 = beats_transferred();
    gap = stream_opts();
    gap.after = 40;
    if (engage_at.frame < 0) write_hold(hold);
    foreach (frames[i]) tags.push_back(send_frame(frames[i], gap));

    if (engage_at.frame >= 0) begin
      at = beats0 + beat_of(engage_at, frame_beats, band_beats, tiles_y);
      `WAIT_FOR(ok, beats_transferred() >= at, 4000000, "the band that engages the hold")
      wait_cycles(margin);
      counts(engaged);
      `CHECK(engaged.inflight == 0,
             ("%s: %0d records in flight when the hold is engaged", name, engaged.inflight))
      write_hold(hold);
    end
    at = beats0 + beat_of(release_at, frame_beats, band_beats, tiles_y);
    `WAIT_FOR(ok, beats_transferred() >= at, 4000000, "the band that releases the hold")
    wait_cycles(margin);
    counts(held);
    identity(held, name);
    rd(REG_CNT_REC_MADE);
    rd(REG_CNT_REC_OVERFLOW);
    rd(REG_REC_INFLIGHT);
    write_hold(0);

    // Expected outcome in making order, tile records band by band and then
    // the frame record. Records under the hold fill the buffer and later ones
    // are dropped.
    foreach (tags[j]) begin
      int unsigned number = frame_number(tags[j]);
      for (int band = 0; band <= tiles_y; band++) begin
        int count = band < tiles_y ? tiles_x : 1;
        int phase = phase_of(j, band, engage_at, release_at);
        for (int i = 0; i < count; i++) begin
          record_key_t k = record_key(number, band < tiles_y ? band * tiles_x + i : -1);
          bit full;
          made.push_back(k);
          if (phase < 2) before_release++;
          if (phase == 1) begin
            full = under >= BUFFER;
            under++;
            if (full) begin
              dropped++;
              continue;
            end
          end
          expected[packed_key(k)] = 1;
        end
      end
    end
    `CHECK(held.made - at_start.made == before_release,
           ("%s: %0d records made before the release, expected %0d", name, held.made - at_start.made,
            before_release))
    `CHECK(held.overflow - at_start.overflow == dropped,
           ("%s: %0d records dropped before the release, expected %0d", name,
            held.overflow - at_start.overflow, dropped))
    buffered = under < BUFFER ? under : BUFFER;
    `CHECK(held.inflight == buffered,
           ("%s: REC_INFLIGHT %0d at the release, expected %0d", name, held.inflight, buffered))

    wait_stream();
    wait_cycles(build.latency + 800);
    drain(400000);
    wait_cycles(200);
    seen.open_window = 0;
    counts(at_end);
    identity(at_end, name);
    rd(REG_CNT_REC_MADE);
    rd(REG_CNT_REC_WRITTEN);
    rd(REG_CNT_REC_OVERFLOW);
    rd(REG_RING_WR);
    `CHECK(at_end.made - at_start.made == made.size(),
           ("%s: %0d records made in all, expected %0d", name, at_end.made - at_start.made, made.size()))
    `CHECK(at_end.overflow - at_start.overflow == dropped,
           ("%s: overflow count rose by %0d in all, expected %0d", name,
            at_end.overflow - at_start.overflow, dropped))
    `CHECK(at_end.written - at_start.written == expected.num(),
           ("%s: %0d records written, expected %0d", name, at_end.written - at_start.written,
            expected.num()))
    `CHECK(same_keys(seen.keys, expected),
           ("%s: the records written are not the expected %0d", name, expected.num()))
    foreach (made[i]) begin
      bit kept = expected.exists(packed_key(made[i]));
      if (kept != seen.keys.exists(packed_key(made[i])))
        info($sformatf("%s: frame %0d %s %0d %s", name, made[i].number,
                       made[i].tile < 0 ? "frame record" : "tile", made[i].tile,
                       kept ? "missing" : "written although it should have been dropped"));
    end
    info($sformatf("%s: %0d records made, %0d written, %0d dropped as overflow", name, made.size(),
                   seen.keys.num(), dropped));
  endtask

  // RELEASE IN MID-FRAME
  // Three windows at the case's grid in mode 2. Every channel is held from
  // before a frame and released between its third and last band. WREADY is
  // held across two frames and released inside the second. BVALID is held
  // from the end of a frame's first band until between that frame's record
  // and the next frame's first band.
  task records_release();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int tiles_x = int'(c.value("tiles_x"));
    int tiles_y = int'(c.value("tiles_y"));
    int tile = 1 << c.value("tile_log2");
    geometry_t grid;

    bring_up(e);

    grid = geometry(c.width, c.height, int'(c.value("tile_log2")), tiles_x, tiles_y);
    write_set(c, e, grid, 2, 0);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], stream_opts()));
    wait_stream();
    wait_cycles(build.latency + 300);

    release_window("all channels, released before the last band", HOLD_AW | HOLD_W | HOLD_B,
                   listed(c.frames[1]), point(-1, 0), point(0, tiles_y - 2), tiles_x, tiles_y, tile);
    release_window("WREADY, released inside the second frame", HOLD_W,
                   listed(c.frames[2], c.frames[3]), point(-1, 0), point(1, tiles_y / 2 - 1), tiles_x,
                   tiles_y, tile);
    release_window("BVALID, engaged and released across a frame end", HOLD_B,
                   listed(c.frames[4], c.frames[5]), point(0, 0), point(0, tiles_y), tiles_x, tiles_y,
                   tile);

    closing(c, 6);
  endtask

  // RECORD BUFFER OVERFLOW
  // One held window per record mode, each on another write channel.
  task records_hold();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    geometry_t one_tile;
    geometry_t grid;
    frame_list_t frames;
    int scenes = 0;

    bring_up(e);

    // Mode 0 with AWREADY held and mode 1 with WREADY held run twelve one-tile
    // frames that all trigger, so three frame records find the buffer full.
    one_tile = geometry(128, 128, 6, 1, 1);
    foreach (c.frame_kind[i]) scenes += int'(c.frame_kind[i] == "scene");
    // Top-left corners, so a one-tile frame still meets the frame-length rule
    // of the largest L.
    for (int j = 0; j < 12; j++) frames.push_back(crop(c.frames[j % scenes], 128));
    write_set(c, e, one_tile, 0, 1);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    held_window("mode 0, AWREADY held", HOLD_AW, frames, 0, 1);

    write_set(c, e, one_tile, 1, 0);
    ctrl(CTRL_APPLY);
    held_window("mode 1, WREADY held", HOLD_W, frames, 1, 1);

    // Mode 2 with BVALID held makes 17 records from one frame of 16 tiles, so
    // the last seven tile records and the frame record are dropped.
    grid = geometry(c.width, c.height, int'(c.value("tile_log2")), int'(c.value("tiles_x")),
                    int'(c.value("tiles_y")));
    write_set(c, e, grid, 2, 0);
    ctrl(CTRL_APPLY);
    held_window("mode 2, BVALID held", HOLD_B, listed(c.frames[0]), 2, grid.tiles_x * grid.tiles_y);

    // normal traffic drops nothing more
    closing(c, 1);
    `CHECK(triggers_seen() == triggers_expected(),
           ("trigger_o rose %0d times, the model expected %0d", triggers_seen(), triggers_expected()))
  endtask

  // DISPATCH
  function longint unsigned budget(string name);
    case (name)
      "records_hold", "records_release": return 3000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "records_hold": records_hold();
      "records_release": records_release();
      default: ;
    endcase
  endtask
endclass
