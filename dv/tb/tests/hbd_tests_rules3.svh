typedef class hbd_rules3_step;

// GRID OF A SHADOWED SET
typedef struct {
  int w;
  int h;
  int t;  // TILE_LOG2
  int x0;
  int y0;
  int tx;
  int ty;
} hbd_rules3_grid_t;

// A frame end planted in a frame, at a beat of a line
typedef struct {
  string what;
  int kind;
  int line;
  int beat;
} hbd_rules3_cut_t;

// Closed-form features of a one-tile frame
typedef struct {
  int cx, cy, varx, vary, cov, elong, area, peak;
} hbd_rules3_shape_t;

class hbd_tests_rules3 extends hbd_tests_base;

  // FEATURE FORMAT
  localparam int FEAT_MAX = (1 << 23) - 1;
  localparam int FEAT_MIN = -(1 << 23);
  localparam int S_CX = 1, S_CY = 2, S_VARX = 3, S_VARY = 4, S_COV = 5, S_ELONG = 6;
  localparam int S_AREA_B = 14, S_AREA_SAT = 15, S_PEAK = 16, S_FRAC_B = 17;
  localparam int S_DLOGFLUX = 18, S_DLOGMIN = 19, S_DPEAK = 20, S_DCX = 21, S_DCY = 22;
  localparam int S_OFFX_B = 23, S_OFFY_B = 24;
  localparam int unsigned TEMPORAL_FLAGS = 32'h007C_0000;  // slots 18 to 22
  localparam int unsigned BRIGHT_FLAGS = 32'h0182_3F80;  // slots 7 to 13, 17, 23 and 24

  // RECORD FLAGS
  localparam int F_INJECTED = 0, F_HIT = 2, F_TRIGGER = 3, F_HIST_RESET = 4;

  // FRAME ENDS
  localparam int CUT_SHORT = 0;
  localparam int CUT_LONG = 1;
  localparam int CUT_MISSING = 2;

  // ONE-TILE SHAPES
  localparam int SHAPE_UNIFORM = 0;
  localparam int SHAPE_DIAGONAL = 1;
  localparam int SHAPE_ANTI = 2;
  localparam int SHAPE_RIGHT = 3;
  localparam int SHAPE_LEFT = 4;
  localparam int SHAPE_BOTTOM = 5;

  localparam int unsigned THR_MIN = 32'h8000_0000;
  localparam int unsigned THR_MAX = 32'h7FFF_FFFF;

  int pedestal;  // PEDESTAL of the set last written

  function new();
    timestamp_load = 64'h0000_0003_0007_0000;
  endfunction

  function longint unsigned budget(string name);
    case (name)
      "rules3_grid_offset": return 3000000;
      "rules3_discard_edges": return 3000000;
      "rules3_frame_limits": return 3000000;
      "rules3_tile_max": return 4000000;
      "rules3_score_limits": return 3000000;
      "rules3_split_slots": return 3000000;
      "rules3_history_fields": return 3000000;
      "rules3_pixel_levels": return 2000000;
      "rules3_round_ties": return 2000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "rules3_grid_offset": rules3_grid_offset();
      "rules3_discard_edges": rules3_discard_edges();
      "rules3_frame_limits": rules3_frame_limits();
      "rules3_tile_max": rules3_tile_max();
      "rules3_score_limits": rules3_score_limits();
      "rules3_split_slots": rules3_split_slots();
      "rules3_history_fields": rules3_history_fields();
      "rules3_pixel_levels": rules3_pixel_levels();
      "rules3_round_ties": rules3_round_ties();
      default: ;
    endcase
  endtask

  // BUILD AND CASES
  function string case_name(string suffix);
    string prefix;
    prefix = build.tile_max == 64 ? "top_small_"
           : build.tile_max == 256 ? "top_middle_"
           : build.tile_max == 1024 ? "top_large_"
           : "top_default_";
    return {prefix, suffix};
  endfunction

  function int full_scale();
    return (1 << build.pixel_w) - 1;
  endfunction

  function int tile_max_log2();
    int t = 0;
    while ((2 << t) <= build.tile_max) t++;
    return t;
  endfunction

  // RECORD FIELDS
  static function int rec_type(record_t r);
    return int'(r.w[0] & 32'hFF);
  endfunction

  static function int rec_tile(record_t r);
    return int'((r.w[0] >> 16) & 32'h3F);
  endfunction

  static function int rec_class(record_t r);
    return int'((r.w[0] >> 24) & 32'h3);
  endfunction

  static function bit rec_flag(record_t r, int flag);
    return r.w[0][8+flag];
  endfunction

  static function int feature(record_t r, int slot);
    return int'(r.w[16+slot]);
  endfunction

  static function longint score(record_t r, int cls);
    return longint'(int'(r.w[8+cls]));
  endfunction

  // Checked records of one frame and type, in the order they were written
  function records_t frame_records(int unsigned frame, int kind);
    records_t all = records_log();
    records_t out;
    foreach (all[i])
      if (all[i].okay && all[i].w[1] == frame && rec_type(all[i]) == kind) out.push_back(all[i]);
    return out;
  endfunction

  // ARITHMETIC
  // num / den rounded to the nearest integer, ties to even, den > 0
  static function longint rne_div(longint num, longint den);
    longint mag = num < 0 ? -num : num;
    longint q = mag / den;
    longint r = mag - q * den;
    if (2 * r > den || (2 * r == den && q % 2 != 0)) q++;
    return num < 0 ? -q : q;
  endfunction

  static function int log2_exact(longint unsigned x);
    int e = 0;
    while ((longint'(1) << e) < x) e++;
    return e;
  endfunction

  // SHADOWED SET
  function hbd_rules3_grid_t grid(int w, int h, int t, int x0, int y0, int tx, int ty);
    hbd_rules3_grid_t g;
    g.w = w;
    g.h = h;
    g.t = t;
    g.x0 = x0;
    g.y0 = y0;
    g.tx = tx;
    g.ty = ty;
    return g;
  endfunction

  task write_grid(hbd_rules3_grid_t g);
    wr(REG_FRAME_W, g.w);
    wr(REG_FRAME_H, g.h);
    wr(REG_TILE_LOG2, g.t);
    wr(REG_GRID_X0, g.x0);
    wr(REG_GRID_Y0, g.y0);
    wr(REG_TILES_X, g.tx);
    wr(REG_TILES_Y, g.ty);
  endtask

  task write_levels(int pedestal_level, int sat_level, int bright_thr);
    pedestal = pedestal_level;
    wr(REG_PEDESTAL, pedestal_level);
    wr(REG_SAT_LEVEL, sat_level);
    wr(REG_BRIGHT_THR, bright_thr);
  endtask

  task write_thresholds(int unsigned thr[4]);
    for (int unsigned i = 0; i < 4; i++) wr(REG_CLASS_THR0 + 4 * i, thr[i]);
  endtask

  task write_case_thresholds(hbd_ensemble e);
    int unsigned thr[4];
    foreach (thr[i]) thr[i] = e.thr[i];
    write_thresholds(thr);
  endtask

  task write_decision(int k, int n, int mode, int width);
    wr(REG_PERSIST, k << PERSIST_K_LSB | n << PERSIST_N_LSB);
    wr(REG_RECORD_MODE, mode);
    wr(REG_TRIG_WIDTH, width);
  endtask

  task apply(int unsigned more = 0);
    wr(REG_CTRL, 32'd1 << CTRL_APPLY | more);
  endtask

  task closing_checks();
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                             REG_FRAME_NUM, REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_WR,
                             REG_REC_INFLIGHT};
    closing_sequence(regs, 1);
  endtask

  // FRAMES
  // A case frame repeated to fill w x h
  function hbd_frame tiled(hbd_frame f, int w, int h);
    hbd_frame out = new(w, h);
    for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) out.pix[y * w + x] = f.pix[(y % f.h) * f.w + (x % f.w)];
    return out;
  endfunction

  function beats_t first_beats(hbd_frame f, int count);
    beats_t beats;
    beat_t b;
    for (int i = 0; i < count; i++) begin
      int y = i / (f.w / 4);
      int x = 4 * (i % (f.w / 4));
      b.data = {f.pix[y*f.w+x+3], f.pix[y*f.w+x+2], f.pix[y*f.w+x+1], f.pix[y*f.w+x]};
      b.user = i == 0;
      b.last = x == f.w - 4;
      beats.push_back(b);
    end
    return beats;
  endfunction

  // Tile j of n holds one pixel of mark_value(j) at (mark_u, mark_v), the
  // first tile at its top-left corner and the last at its bottom-right.
  static function int mark_u(int j, int n, int side);
    return j == 0 ? 0 : j == n - 1 ? side - 1 : (13 * j + 5) % side;
  endfunction

  static function int mark_v(int j, int n, int side);
    return j == 0 ? 0 : j == n - 1 ? side - 1 : (29 * j + 3) % side;
  endfunction

  static function int mark_value(int j);
    return 1000 + 37 * j;
  endfunction

  // Pixels outside the grid are full scale, so one that leaks into a tile
  // moves its peak and centroid.
  function hbd_frame marker_frame(hbd_rules3_grid_t g);
    hbd_frame f = new(g.w, g.h);
    int side = 1 << g.t;
    int n = g.tx * g.ty;
    for (int y = 0; y < g.h; y++)
      for (int x = 0; x < g.w; x++)
        if (x < g.x0 || x >= g.x0 + g.tx * side || y < g.y0 || y >= g.y0 + g.ty * side)
          f.pix[y * g.w + x] = 16'hFFFF;
    for (int j = 0; j < n; j++) begin
      int x = g.x0 + (j % g.tx) * side + mark_u(j, n, side);
      int y = g.y0 + (j / g.tx) * side + mark_v(j, n, side);
      f.pix[y * g.w + x] = 16'(mark_value(j));
    end
    return f;
  endfunction

  // Tile records of a marker frame against the grid rules: index order,
  // PEAK, tile-local centroid and zero spread.
  task check_markers(string what, hbd_rules3_grid_t g, int unsigned frame);
    records_t tiles = frame_records(frame, 1);
    int side = 1 << g.t;
    int n = g.tx * g.ty;
    `CHECK(tiles.size() == n, ("%s: %0d tile records, the grid has %0d tiles", what, tiles.size(), n))
    foreach (tiles[i]) begin
      record_t r = tiles[i];
      int j = rec_tile(r);
      int peak = mark_value(j) - pedestal;
      int cx = mark_u(j, n, side) << (23 - g.t);
      int cy = mark_v(j, n, side) << (23 - g.t);
      `CHECK(j == i, ("%s: tile record %0d is for tile %0d", what, i, j))
      `CHECK(feature(r, S_PEAK) == peak && feature(r, S_CX) == cx && feature(r, S_CY) == cy &&
             feature(r, S_VARX) == 0 && feature(r, S_VARY) == 0 && feature(r, S_COV) == 0,
             ("%s: tile %0d PEAK %0d CX %0d CY %0d VARX %0d VARY %0d COV %0d, expected %0d %0d %0d 0 0 0",
              what, j, feature(r, S_PEAK), feature(r, S_CX), feature(r, S_CY), feature(r, S_VARX),
              feature(r, S_VARY), feature(r, S_COV), peak, cx, cy))
    end
  endtask

  // GRID OFF THE ORIGIN
  // Grids whose origin is not a multiple of T, with an odd GRID_Y0, tile
  // counts across that are not powers of two (5, 7 and 3) and pixels left,
  // right, above and below the grid. A marker frame is checked against the
  // grid rules, and two scene frames against the model.
  task rules3_grid_offset();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_rules3_grid_t grids[$];
    int marks[$];

    grids.push_back(grid(340, 200, 6, 12, 3, 5, 3));
    grids.push_back(grid(456, 200, 6, 4, 1, 7, 3));
    if (build.tile_max >= 128) grids.push_back(grid(408, 272, 7, 20, 7, 3, 2));
    else info("grid of T = 128 not tried: TILE_MAX is 64");

    bring_up();
    onnx_register(e);
    load(IMAGE_A, e.image);
    write_levels(int'(c.value("pedestal")), int'(c.value("sat_level")), int'(c.value("bright_thr")));
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    foreach (grids[i]) begin
      hbd_rules3_grid_t g = grids[i];
      write_grid(g);
      apply(i == 0 ? 32'd1 << CTRL_SWAP : 0);
      marks.push_back(send_frame(marker_frame(g), back_to_back(300)));
      void'(send_frame(tiled(c.frames[i], g.w, g.h), traffic()));
      void'(send_frame(tiled(c.frames[i + 3], g.w, g.h), traffic()));
      settle();
      drain(400000);
      check_markers($sformatf("grid %0d x %0d of T = %0d at (%0d, %0d)", g.tx, g.ty, 1 << g.t, g.x0, g.y0),
                    g, frame_number(marks[i]));
    end
    closing_checks();
  endtask

  // DISCARDS AGAINST TILE ENDS
  // Frame ends planted on a band's last line on the last beat of a tile's
  // segment and one beat after it, a tuser beat on the same two places, a
  // long line, a short line below the grid and one on the line above a
  // band's last. The grid starts two beats in, so segment ends are not on
  // multiples of 16 beats. The tile records of each discarded frame must be
  // exactly the tiles whose last segment ended before the discarding beat,
  // with no frame record, and a clean frame follows each.
  function hbd_rules3_cut_t cut(string what, int kind, int line, int beat);
    hbd_rules3_cut_t k;
    k.what = what;
    k.kind = kind;
    k.line = line;
    k.beat = beat;
    return k;
  endfunction

  static function int segment_end(hbd_rules3_grid_t g, int col);
    return g.x0 / 4 + (col + 1) * ((1 << g.t) / 4) - 1;
  endfunction

  static function longint unsigned scored_before(hbd_rules3_grid_t g, int line, int beat);
    longint unsigned mask = 0;
    for (int r = 0; r < g.ty; r++) begin
      int last = g.y0 + (r + 1) * (1 << g.t) - 1;
      for (int col = 0; col < g.tx; col++)
        if (last < line || (last == line && segment_end(g, col) < beat))
          mask |= longint'(1) << (r * g.tx + col);
    end
    return mask;
  endfunction

  task rules3_discard_edges();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int scenes = c.frames.size() - 3;
    hbd_rules3_grid_t g = grid(264, 140, 6, 8, 2, 3, 2);
    int side = 1 << g.t;
    int beats = g.w / 4;
    int band0 = g.y0 + side - 1;
    int band1 = g.y0 + 2 * side - 1;
    hbd_rules3_cut_t cuts[$];

    cuts.push_back(cut("tlast on tile 1's last beat", CUT_SHORT, band0, segment_end(g, 1)));
    cuts.push_back(cut("tlast one beat after tile 1's last beat", CUT_SHORT, band0, segment_end(g, 1) + 1));
    cuts.push_back(cut("tuser on tile 0's last beat", CUT_MISSING, band0, segment_end(g, 0)));
    cuts.push_back(cut("tuser one beat after tile 0's last beat", CUT_MISSING, band0, segment_end(g, 0) + 1));
    cuts.push_back(cut("long line right of the grid", CUT_LONG, band1, beats - 1));
    cuts.push_back(cut("tlast on beat 0", CUT_SHORT, band1, 0));
    cuts.push_back(cut("tlast on the line above the band's last", CUT_SHORT, band0 - 1, beats - 2));
    cuts.push_back(cut("tlast below the grid", CUT_SHORT, band1 + 6, 5));
    cuts.push_back(cut("tuser after the band's last segment", CUT_MISSING, band1, segment_end(g, 2) + 1));

    bring_up();
    load(IMAGE_A, e.image);
    write_grid(g);
    write_levels(int'(c.value("pedestal")), int'(c.value("sat_level")), int'(c.value("bright_thr")));
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
    void'(send_frame(tiled(c.frames[0], g.w, g.h), traffic()));
    settle();

    foreach (cuts[i]) begin
      hbd_rules3_cut_t k = cuts[i];
      hbd_frame f = tiled(c.frames[(i + 1) % scenes], g.w, g.h);
      stream_opts_t o = back_to_back(200);
      longint unsigned want = scored_before(g, k.line, k.beat);
      longint unsigned seen = 0;
      records_t tiles;
      int tag;
      int unsigned frame;

      if (k.kind == CUT_MISSING) begin
        tag = send_beats(first_beats(f, k.line * beats + k.beat), back_to_back(0));
      end else begin
        if (k.kind == CUT_SHORT) begin
          o.short_line = k.line;
          o.short_beat = k.beat;
        end else begin
          o.long_line = k.line;
          o.long_extra = 1;
        end
        o.lines = k.line + 1;
        tag = send_frame(f, o);
      end
      void'(send_frame(tiled(c.frames[(i + 2) % scenes], g.w, g.h), back_to_back(200)));
      settle();
      drain(200000);
      frame = frame_number(tag);
      tiles = frame_records(frame, 1);
      foreach (tiles[j]) seen |= longint'(1) << rec_tile(tiles[j]);
      `CHECK(frame != 0 && seen == want && tiles.size() == $countones(want) &&
             frame_records(frame, 2).size() == 0,
             ("%s (line %0d, beat %0d): tile records 0x%02x (%0d), frame records %0d, expected tiles 0x%02x and no frame record",
              k.what, k.line, k.beat, seen, tiles.size(), frame_records(frame, 2).size(), want))
    end
    closing_checks();
  endtask

  // LARGEST FRAMES AND THE SMALLEST
  // A 4096 x 64 frame with eight tiles at its right edge, a 64 x 4096 frame
  // with 64 tiles in one column, and the smallest valid frame sent back to
  // back with every frame hitting, so every trigger must come at e0 + L.
  task rules3_frame_limits();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_rules3_grid_t limits[2];
    hbd_rules3_grid_t least;
    int unsigned all_hit[4] = '{THR_MIN, THR_MIN, THR_MIN, THR_MIN};
    int height = 64;
    int frames = 8;
    longint unsigned triggers0;
    int unsigned count0;
    int unsigned count;

    limits[0] = grid(4096, 64, 6, 4096 - 8 * 64, 0, 8, 1);
    limits[1] = grid(64, 4096, 6, 0, 0, 1, 64);
    while (16 * height <= int'(build.latency)) height += 4;
    least = grid(64, height, 6, 0, 0, 1, 1);

    bring_up();
    onnx_register(e);
    load(IMAGE_A, e.image);
    write_levels(int'(c.value("pedestal")), int'(c.value("sat_level")), int'(c.value("bright_thr")));
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    foreach (limits[i]) begin
      int tag;
      write_grid(limits[i]);
      apply(i == 0 ? 32'd1 << CTRL_SWAP : 0);
      tag = send_frame(marker_frame(limits[i]), back_to_back(300));
      settle();
      drain(400000);
      check_markers($sformatf("%0d x %0d frame", limits[i].w, limits[i].h), limits[i], frame_number(tag));
    end

    write_grid(least);
    write_thresholds(all_hit);
    write_decision(1, 1, 2, 200);
    apply();
    triggers0 = triggers_seen();
    rd_value(REG_CNT_TRIGGERS, count0);
    for (int j = 0; j < frames; j++)
      void'(send_frame(tiled(c.frames[j], least.w, least.h), back_to_back(0)));
    settle();
    drain(200000);
    rd_value(REG_CNT_TRIGGERS, count);
    `CHECK(triggers_seen() - triggers0 == frames && count - count0 == frames,
           ("%0d frames of 64 x %0d back to back, all hitting: trigger_o rose %0d times, CNT_TRIGGERS moved by %0d",
            frames, height, triggers_seen() - triggers0, count - count0))
    closing_checks();
  endtask

  // ONE TILE OF TILE_MAX
  // Frames of one T x T tile at T = TILE_MAX, where the sums are widest: a
  // tile at full scale, two opposite corners both ways, the right and left
  // columns and the bottom row. Every pixel that is not zero is full scale,
  // saturated and bright, so the bright set is the whole set. The centroids,
  // variances, covariance, elongation, areas, peak and centroid shifts have
  // closed forms at the ends of their ranges and are checked exactly.
  function hbd_frame shape_frame(int side, int kind);
    hbd_frame f = new(side, side);
    shortint unsigned full = 16'(full_scale());
    for (int i = 0; i < side; i++)
      case (kind)
        SHAPE_UNIFORM: for (int x = 0; x < side; x++) f.pix[i * side + x] = full;
        SHAPE_RIGHT: f.pix[i * side + side - 1] = full;
        SHAPE_LEFT: f.pix[i * side] = full;
        SHAPE_BOTTOM: f.pix[(side - 1) * side + i] = full;
        default: ;
      endcase
    if (kind == SHAPE_DIAGONAL) begin
      f.pix[0] = full;
      f.pix[side * side - 1] = full;
    end
    if (kind == SHAPE_ANTI) begin
      f.pix[side - 1] = full;
      f.pix[(side - 1) * side] = full;
    end
    return f;
  endfunction

  function hbd_rules3_shape_t shape_expect(int kind, int t);
    hbd_rules3_shape_t s;
    longint side = longint'(1) << t;
    int half = int'((side - 1) << (22 - t));  // (T - 1) / 2T
    int top = int'((side - 1) << (23 - t));  // (T - 1) / T
    int spread = int'(rne_div((longint'(1) << 25) * (side * side - 1), 12 * side * side));
    int corner = int'(((side - 1) * (side - 1)) << (23 - 2 * t));
    s.cx = half;
    s.cy = half;
    s.varx = spread;
    s.vary = spread;
    s.cov = 0;
    s.elong = 0;
    s.area = 1 << 22;
    s.peak = full_scale();
    case (kind)
      SHAPE_DIAGONAL, SHAPE_ANTI: begin
        s.varx = corner;
        s.vary = corner;
        s.cov = kind == SHAPE_DIAGONAL ? corner : -corner;
        s.area = 2 << (22 - 2 * t);
      end
      SHAPE_RIGHT, SHAPE_LEFT: begin
        s.cx = kind == SHAPE_RIGHT ? top : 0;
        s.varx = 0;
        s.elong = -(1 << 22);
        s.area = int'(side << (22 - 2 * t));
      end
      SHAPE_BOTTOM: begin
        s.cy = top;
        s.vary = 0;
        s.elong = 1 << 22;
        s.area = int'(side << (22 - 2 * t));
      end
      default: ;
    endcase
    return s;
  endfunction

  task rules3_tile_max();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int t = tile_max_log2();
    int side = 1 << t;
    int kinds[6] = '{SHAPE_UNIFORM, SHAPE_DIAGONAL, SHAPE_ANTI, SHAPE_RIGHT, SHAPE_LEFT, SHAPE_BOTTOM};
    string names[6] = '{"full-scale tile", "corners on the diagonal", "corners on the other diagonal",
                        "right column", "left column", "bottom row"};
    int tags[6];
    hbd_rules3_shape_t previous;

    bring_up();
    onnx_register(e);
    load(IMAGE_A, e.image);
    write_grid(grid(side, side, t, 0, 0, 1, 1));
    write_levels(0, full_scale(), full_scale() - 1);
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
    foreach (kinds[k]) tags[k] = send_frame(shape_frame(side, kinds[k]), back_to_back(300));
    settle();
    drain(400000);

    foreach (kinds[k]) begin
      hbd_rules3_shape_t s = shape_expect(kinds[k], t);
      records_t tiles = frame_records(frame_number(tags[k]), 1);
      int got[32];
      int want[32];
      bit same = 1'b1;
      int unsigned fflags;
      `CHECK(tiles.size() == 1, ("T = %0d, %s: %0d tile records", side, names[k], tiles.size()))
      if (tiles.size() != 1) continue;
      foreach (got[i]) got[i] = feature(tiles[0], i);
      fflags = tiles[0].w[6];
      want = got;
      for (int b = 0; b < 2; b++) begin
        want[7*b+S_CX] = s.cx;
        want[7*b+S_CY] = s.cy;
        want[7*b+S_VARX] = s.varx;
        want[7*b+S_VARY] = s.vary;
        want[7*b+S_COV] = s.cov;
        want[7*b+S_ELONG] = s.elong;
      end
      want[S_AREA_B] = s.area;
      want[S_AREA_SAT] = s.area;
      want[S_PEAK] = s.peak;
      want[S_FRAC_B] = 0;
      want[S_OFFX_B] = 0;
      want[S_OFFY_B] = 0;
      want[S_DPEAK] = 0;
      want[S_DCX] = k == 0 ? 0 : s.cx - previous.cx;
      want[S_DCY] = k == 0 ? 0 : s.cy - previous.cy;
      for (int i = 25; i < 32; i++) want[i] = 0;
      foreach (want[i])
        if (got[i] != want[i]) begin
          same = 1'b0;
          info($sformatf("T = %0d, %s: slot %0d is %0d, expected %0d", side, names[k], i, got[i], want[i]));
        end
      `CHECK(same && fflags == (k == 0 ? TEMPORAL_FLAGS : 0),
             ("T = %0d, %s: features differ from their closed forms (FFLAGS 0x%08x)", side, names[k], fflags))
      previous = s;
    end
    closing_checks();
  endtask

  // SCORE AND MARGIN LIMITS
  // Every tree reaches leaf 0 when PEAK <= 1000 and its right-hand leaf
  // otherwise. Leaves at +32767 and -32768 in every tree and bases at
  // +-2^23 give scores beyond 24 bits, and class thresholds at -2^31 and
  // 2^31 - 1 give margins beyond 32 bits. A second model declares two
  // classes and puts its leaves on classes 2 and 3, which the decision must
  // leave out. Scores, tile and frame winners and hits are computed here.
  function bytes_t limit_model(int unsigned id, int classes, int left_class, int left_leaf,
                               int right_class, int right_leaf);
    hbd_rules_model m = new();
    m.id = id;
    m.classes = classes;
    m.base = '{32'h007F_FFFF, 32'hFF80_0000, 0, 5};
    for (int i = 0; i < build.trees; i++) begin
      m.node(0, 0, i, S_PEAK, 1000);
      m.leaf(0, i, left_leaf, left_class);
      m.leaf(1 << (build.depth - 1), i, right_leaf, right_class);
    end
    return m.image();
  endfunction

  task rules3_score_limits();
    int peaks[2] = '{500, 3000};
    longint base[4] = '{(1 << 23) - 1, -(1 << 23), 0, 5};
    hbd_frame f = new(128, 64);
    longint top0 = base[0] + longint'(build.trees) * 32767;  // class 0 of tile 0 under the first model
    longint low1 = base[1] - longint'(build.trees) * 32768;  // class 1 of tile 1
    int unsigned sets[5][4];
    int classes[5] = '{4, 4, 4, 2, 2};
    int left_class[2] = '{0, 2};
    int right_class[2] = '{1, 3};
    int left_leaf[2] = '{32767, 32767};
    int right_leaf[2] = '{-32768, 32767};
    longint expected_triggers = 0;
    longint unsigned triggers0;

    sets[0] = '{THR_MIN, THR_MAX, THR_MAX, THR_MAX};
    sets[1] = '{int'(top0), THR_MAX, THR_MAX, THR_MAX};
    sets[2] = '{int'(top0 + 1), int'(low1 + 1), THR_MAX, THR_MAX};
    sets[3] = '{THR_MAX, THR_MAX, THR_MIN, THR_MIN};
    sets[4] = '{THR_MAX, THR_MIN, THR_MIN, THR_MIN};
    f.pix[10 * 128 + 10] = 16'(peaks[0]);
    f.pix[30 * 128 + 84] = 16'(peaks[1]);

    bring_up();
    triggers0 = triggers_seen();
    load(IMAGE_A, limit_model(32'h5C0E, 4, left_class[0], left_leaf[0], right_class[0], right_leaf[0]));
    write_grid(grid(128, 64, 6, 0, 0, 2, 1));
    write_levels(0, full_scale(), full_scale());
    write_decision(1, 1, 2, 4);
    foreach (sets[s]) begin
      int m = classes[s] == 4 ? 0 : 1;
      longint margin[2];
      int winner_class[2];
      int winner = 0;
      int tag;
      int unsigned frame;
      records_t tiles;
      records_t framed;
      bit hit;

      if (s == 3) load(IMAGE_B, limit_model(32'h5C0F, 2, left_class[1], left_leaf[1], right_class[1], right_leaf[1]));
      write_thresholds(sets[s]);
      apply(s == 0 || s == 3 ? 32'd1 << CTRL_SWAP : 0);
      tag = send_frame(f, back_to_back(300));
      settle();
      drain(200000);
      frame = frame_number(tag);
      tiles = frame_records(frame, 1);
      framed = frame_records(frame, 2);
      `CHECK(tiles.size() == 2 && framed.size() == 1,
             ("threshold set %0d: %0d tile and %0d frame records", s, tiles.size(), framed.size()))
      if (tiles.size() != 2 || framed.size() != 1) continue;

      foreach (tiles[i]) begin
        longint want[4];
        bit right = peaks[i] > 1000;
        int cls = 0;
        bit same;
        foreach (want[k]) want[k] = base[k];
        if (right) want[right_class[m]] += longint'(build.trees) * right_leaf[m];
        else want[left_class[m]] += longint'(build.trees) * left_leaf[m];
        for (int k = 1; k < classes[s]; k++)
          if (want[k] - longint'(int'(sets[s][k])) > want[cls] - longint'(int'(sets[s][cls]))) cls = k;
        margin[i] = want[cls] - longint'(int'(sets[s][cls]));
        winner_class[i] = cls;
        same = rec_tile(tiles[i]) == i && rec_class(tiles[i]) == cls && rec_flag(tiles[i], F_HIT) == (margin[i] >= 0);
        for (int k = 0; k < classes[s]; k++) same = same && score(tiles[i], k) == want[k];
        `CHECK(same, ("threshold set %0d, tile %0d: class %0d hit %0d scores %0d %0d %0d %0d, expected class %0d margin %0d scores %0d %0d %0d %0d",
                      s, rec_tile(tiles[i]), rec_class(tiles[i]), rec_flag(tiles[i], F_HIT), score(tiles[i], 0),
                      score(tiles[i], 1), score(tiles[i], 2), score(tiles[i], 3), cls, margin[i], want[0], want[1],
                      want[2], want[3]))
      end
      if (margin[1] > margin[0]) winner = 1;
      hit = margin[winner] >= 0;
      expected_triggers += hit;
      `CHECK(rec_tile(framed[0]) == winner && rec_class(framed[0]) == winner_class[winner] &&
             rec_flag(framed[0], F_HIT) == hit && rec_flag(framed[0], F_TRIGGER) == hit,
             ("threshold set %0d: frame record tile %0d class %0d hit %0d trigger %0d, expected tile %0d class %0d hit %0d",
              s, rec_tile(framed[0]), rec_class(framed[0]), rec_flag(framed[0], F_HIT),
              rec_flag(framed[0], F_TRIGGER), winner, winner_class[winner], hit))
    end
    closing_checks();
    `CHECK(triggers_seen() - triggers0 == expected_triggers,
           ("trigger_o rose %0d times, the decision rule gives %0d", triggers_seen() - triggers0, expected_triggers))
  endtask

  // FEATURE INDEX AND THRESHOLD LIMITS
  // Tree i < 32 splits on slot i, adding 2^(i % 8) to class i / 8 when it
  // goes right, so each score shows eight comparisons. The thresholds take
  // both ends of the 24-bit range and the values next to zero. Injected
  // vectors put each slot on its threshold, one above, one below, at both
  // ends of the range and at random values, with junk in bits 31:24. Pixel
  // frames follow, whose slots 25 to 31 are zero at the lanes.
  task rules3_split_slots();
    hbd_case c = load_case(case_name("main256"));
    hbd_rules_model m = new();
    int h[32];
    int fixed[11] = '{FEAT_MIN, FEAT_MIN + 1, -(1 << 22), -2, -1, 0, 1, 2, 1 << 22, FEAT_MAX - 1, FEAT_MAX};
    int vectors = 9;
    int values[9][32];
    bytes_t memory_words;
    int unsigned never[4] = '{THR_MAX, THR_MAX, THR_MAX, THR_MAX};
    hbd_rules3_grid_t g = grid(128, 64, 6, 0, 0, 2, 1);
    records_t all;
    int checked = 0;
    int injected = 0;

    foreach (h[i]) h[i] = i < 11 ? fixed[i] : (int'(rand_u64()) <<< 8) >>> 8;
    h[31] = FEAT_MIN;
    h[25] = -1;
    h[27] = 0;
    m.id = 32'h5107;
    m.classes = 4;
    foreach (h[i]) begin
      m.node(0, 0, i, i, h[i]);
      m.leaf(0, i, 0, i / 8);
      m.leaf(1 << (build.depth - 1), i, 1 << (i % 8), i / 8);
    end

    foreach (values[k])
      foreach (h[i])
        case (k)
          0: values[k][i] = h[i];
          1: values[k][i] = h[i] == FEAT_MAX ? h[i] : h[i] + 1;
          2: values[k][i] = h[i] == FEAT_MIN ? h[i] : h[i] - 1;
          3: values[k][i] = FEAT_MAX;
          4: values[k][i] = FEAT_MIN;
          5: values[k][i] = 0;
          default: values[k][i] = (int'(rand_u64()) <<< 8) >>> 8;
        endcase
    memory_words = new[128 * vectors];
    foreach (values[k])
      foreach (h[i])
        put_word(memory_words, 128 * k + 4 * i, (values[k][i] & 32'hFF_FFFF) | (rand_range(0, 255) << 24));

    bring_up();
    load(IMAGE_A, m.image());
    write_grid(g);
    write_levels(int'(c.value("pedestal")), int'(c.value("sat_level")), int'(c.value("bright_thr")));
    write_thresholds(never);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
    void'(send_frame(tiled(c.frames[0], g.w, g.h), traffic()));
    settle();

    mem_put(INJECT, memory_words);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, vectors);
    ctrl(CTRL_INJECT);
    wait_inject(2000000);
    void'(send_frame(tiled(c.frames[1], g.w, g.h), traffic()));
    settle();
    drain(200000);

    all = records_log();
    foreach (all[n]) begin
      record_t r = all[n];
      longint want[4] = '{0, 0, 0, 0};
      int x[32];
      bit same = 1'b1;
      bit inj;
      int k;
      if (!r.okay || rec_type(r) != 1) continue;
      inj = rec_flag(r, F_INJECTED);
      k = rec_tile(r);
      foreach (x[i]) x[i] = inj ? values[k][i] : i < 25 ? feature(r, i) : 0;
      foreach (x[i]) begin
        if (x[i] > h[i]) want[i / 8] += 1 << (i % 8);
        same = same && feature(r, i) == x[i];
      end
      for (int cls = 0; cls < 4; cls++) same = same && score(r, cls) == want[cls];
      `CHECK(same, ("%s tile %0d: scores 0x%02x 0x%02x 0x%02x 0x%02x, the split rule gives 0x%02x 0x%02x 0x%02x 0x%02x",
                    inj ? "injected" : "pixel", k, score(r, 0), score(r, 1), score(r, 2), score(r, 3), want[0],
                    want[1], want[2], want[3]))
      checked++;
      injected += inj;
    end
    `CHECK(injected == vectors && checked == vectors + 2 * g.tx * g.ty,
           ("%0d tile records checked, %0d of them injected, expected %0d and %0d", checked, injected,
            vectors + 2 * g.tx * g.ty, vectors))
    closing_checks();
  endtask

  // HISTORY RESET REQUESTS AND THE 8-FRAME WINDOW
  // Applies that change each geometry field alone must flag the next frame
  // (HIST_RESET, temporal defaults), and applies of FRAME_W and FRAME_H, of
  // the levels, thresholds and decision fields, of unchanged geometry values
  // and a refused set must not. Then ten frames with power-of-two tile
  // fluxes put DLOGMIN's minimum 8 and 9 frames back, an empty entry in the
  // window and a tile with no non-empty entry. DLOGFLUX and DLOGMIN are
  // exact there and are computed here.
  function hbd_frame flux_frame(int side, int tiles_x, longint unsigned flux[4]);
    hbd_frame f = new(tiles_x * side, 2 * side);
    longint unsigned full = full_scale();
    foreach (flux[j]) begin
      longint unsigned left = flux[j];
      for (int i = 0; left > 0; i++) begin
        longint unsigned v = left < full ? left : full;
        f.pix[((j / tiles_x) * side + i / side) * f.w + (j % tiles_x) * side + i % side] = 16'(v);
        left -= v;
      end
    end
    return f;
  endfunction

  task rules3_history_fields();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    hbd_rules3_step steps[$];
    hbd_rules3_step s;
    int w = 136;
    longint unsigned flux[10][4];
    longint unsigned hist[4][$];
    int tags[10];

    s = new("first frame after HIST_CLR", 1);
    steps.push_back(s);
    s = new("no apply", 0);
    steps.push_back(s);
    s = new("FRAME_W and FRAME_H", 0);
    s.set(REG_FRAME_W, 140);
    s.set(REG_FRAME_H, 140);
    steps.push_back(s);
    s = new("levels, thresholds and decision fields", 0);
    s.set(REG_PEDESTAL, c.value("pedestal") + 1);
    s.set(REG_SAT_LEVEL, c.value("sat_level") - 1);
    s.set(REG_BRIGHT_THR, c.value("bright_thr") + 1);
    s.set(REG_CLASS_THR2, 1234);
    s.set(REG_PERSIST, 1 << PERSIST_K_LSB | 3 << PERSIST_N_LSB);
    s.set(REG_TRIG_WIDTH, 9);
    steps.push_back(s);
    s = new("geometry written with its own values", 0);
    s.set(REG_TILE_LOG2, 6);
    s.set(REG_GRID_X0, 0);
    s.set(REG_GRID_Y0, 0);
    s.set(REG_TILES_X, 2);
    s.set(REG_TILES_Y, 2);
    steps.push_back(s);
    s = new("GRID_X0", 1);
    s.set(REG_GRID_X0, 4);
    steps.push_back(s);
    s = new("no apply after GRID_X0", 0);
    steps.push_back(s);
    s = new("GRID_Y0", 1);
    s.set(REG_GRID_Y0, 1);
    steps.push_back(s);
    s = new("TILES_X", 1);
    s.set(REG_TILES_X, 1);
    steps.push_back(s);
    s = new("TILES_Y", 1);
    s.set(REG_TILES_Y, 1);
    steps.push_back(s);
    if (build.tile_max >= 128) begin
      s = new("TILE_LOG2", 1);
      s.set(REG_TILE_LOG2, 7);
      steps.push_back(s);
    end else begin
      info("TILE_LOG2 alone not changed: TILE_MAX is 64");
    end
    s = new("refused set with nine tiles across", 0);
    s.set(REG_TILES_X, 9);
    steps.push_back(s);

    bring_up();
    load(IMAGE_A, e.image);
    write_grid(grid(w, w, 6, 0, 0, 2, 2));
    write_levels(int'(c.value("pedestal")), int'(c.value("sat_level")), int'(c.value("bright_thr")));
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP);
    ctrl(CTRL_HIST_CLR);

    foreach (steps[i]) begin
      records_t tiles;
      records_t framed;
      int tag;
      int unsigned frame;
      bit same;
      s = steps[i];
      foreach (s.offset[j]) begin
        wr(s.offset[j], s.value[j]);
        if (s.offset[j] == REG_FRAME_W) w = int'(s.value[j]);
      end
      if (s.offset.size() != 0) apply();
      tag = send_frame(tiled(c.frames[i % 8], w, w), back_to_back(300));
      settle();
      drain(200000);
      frame = frame_number(tag);
      tiles = frame_records(frame, 1);
      framed = frame_records(frame, 2);
      same = framed.size() == 1 && tiles.size() != 0;
      if (framed.size() == 1) same = same && rec_flag(framed[0], F_HIST_RESET) == s.flagged;
      foreach (tiles[j])
        same = same && rec_flag(tiles[j], F_HIST_RESET) == s.flagged &&
               (s.flagged ? (tiles[j].w[6] & TEMPORAL_FLAGS) == TEMPORAL_FLAGS : !tiles[j].w[6][S_DPEAK]);
      `CHECK(same, ("%s: %0d tile and %0d frame records, HIST_RESET %0s expected with %0s temporal features",
                    s.what, tiles.size(), framed.size(), s.flagged ? "set" : "clear",
                    s.flagged ? "default" : "computed"))
    end

    // 8-FRAME WINDOW
    for (int f = 0; f < 10; f++) begin
      flux[f][0] = f == 0 ? 16 : 256;
      flux[f][1] = f == 9 ? 64 : 0;
      flux[f][2] = longint'(1) << (12 - f);
      flux[f][3] = f == 3 ? 0 : f == 5 ? 512 : 1024;
    end
    write_grid(grid(128, 128, 6, 0, 0, 2, 2));
    write_levels(0, full_scale(), full_scale());
    apply();
    for (int f = 0; f < 10; f++) tags[f] = send_frame(flux_frame(64, 2, flux[f]), back_to_back(300));
    settle();
    drain(400000);
    for (int f = 0; f < 10; f++) begin
      records_t tiles = frame_records(frame_number(tags[f]), 1);
      `CHECK(tiles.size() == 4, ("window frame %0d: %0d tile records", f, tiles.size()))
      foreach (tiles[i]) begin
        int j = rec_tile(tiles[i]);
        longint unsigned n = flux[f][j];
        longint unsigned low = 0;
        int want_flux = 0;
        int want_min = 0;
        bit flux_flag = 1'b1;
        bit min_flag = 1'b1;
        for (int q = 0; q < hist[j].size(); q++)
          if (hist[j][q] != 0 && (low == 0 || hist[j][q] < low)) low = hist[j][q];
        if (n != 0 && hist[j].size() != 0 && hist[j][0] != 0) begin
          want_flux = (log2_exact(n) - log2_exact(hist[j][0])) << 20;
          flux_flag = 1'b0;
        end
        if (n != 0 && low != 0) begin
          want_min = (log2_exact(n) - log2_exact(low)) << 20;
          min_flag = 1'b0;
        end
        `CHECK(feature(tiles[i], S_DLOGFLUX) == want_flux && feature(tiles[i], S_DLOGMIN) == want_min &&
               tiles[i].w[6][S_DLOGFLUX] == flux_flag && tiles[i].w[6][S_DLOGMIN] == min_flag,
               ("window frame %0d tile %0d (flux %0d): DLOGFLUX %0d flag %0d, DLOGMIN %0d flag %0d, expected %0d %0d, %0d %0d",
                f, j, n, feature(tiles[i], S_DLOGFLUX), tiles[i].w[6][S_DLOGFLUX], feature(tiles[i], S_DLOGMIN),
                tiles[i].w[6][S_DLOGMIN], want_flux, flux_flag, want_min, min_flag))
      end
      for (int j = 0; j < 4; j++) begin
        hist[j].push_front(flux[f][j]);
        if (hist[j].size() > 8) void'(hist[j].pop_back());
      end
    end
    closing_checks();
  endtask

  // PIXEL LEVELS ON THEIR EDGES
  // One tile holds pixels at PEDESTAL - 1, PEDESTAL and PEDESTAL + 1, at
  // I = BRIGHT_THR and BRIGHT_THR + 1, at SAT_LEVEL - 1, SAT_LEVEL and full
  // scale, the other only pixels at I = BRIGHT_THR. The second frame repeats
  // it with every bit above PIXEL_W set where the build has such bits.
  // AREA_B, AREA_SAT and PEAK must count exactly the pixels the rules give.
  task rules3_pixel_levels();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int full = full_scale();
    int level = 100;
    int bright = 200;
    int sat = full - 5;
    int values[8] = '{level - 1, level, level + 1, level + bright, level + bright + 1, sat - 1, sat, full};
    int counts[8] = '{3, 4, 2, 3, 5, 2, 4, 1};
    int bright_pixels = 5 + 2 + 4 + 1;
    int sat_pixels = 4 + 1;
    int tags[2];

    bring_up();
    load(IMAGE_A, e.image);
    write_grid(grid(128, 64, 6, 0, 0, 2, 1));
    write_levels(level, sat, bright);
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
    for (int k = 0; k < 2; k++) begin
      hbd_frame f = new(128, 64);
      int at = 0;
      shortint unsigned high = k == 0 || build.pixel_w == 16 ? 0 : 16'(16'hFFFF << build.pixel_w);
      for (int y = 0; y < 64; y++)
        for (int x = 64; x < 128; x++) f.pix[y * 128 + x] = 16'(level + bright) | high;
      foreach (values[i])
        for (int n = 0; n < counts[i]; n++, at++) f.pix[(7 * at % 64) * 128 + (11 * at + 3) % 64] = 16'(values[i]) | high;
      tags[k] = send_frame(f, back_to_back(300));
    end
    settle();
    drain(200000);
    foreach (tags[k]) begin
      records_t tiles = frame_records(frame_number(tags[k]), 1);
      `CHECK(tiles.size() == 2, ("frame %0d: %0d tile records", k, tiles.size()))
      if (tiles.size() != 2) continue;
      `CHECK(feature(tiles[0], S_AREA_B) == bright_pixels << 10 && feature(tiles[0], S_AREA_SAT) == sat_pixels << 10 &&
             feature(tiles[0], S_PEAK) == full - level,
             ("frame %0d tile 0: AREA_B %0d AREA_SAT %0d PEAK %0d, expected %0d %0d %0d", k,
              feature(tiles[0], S_AREA_B), feature(tiles[0], S_AREA_SAT), feature(tiles[0], S_PEAK),
              bright_pixels << 10, sat_pixels << 10, full - level))
      `CHECK(feature(tiles[1], S_AREA_B) == 0 && feature(tiles[1], S_AREA_SAT) == 0 &&
             feature(tiles[1], S_PEAK) == bright && (tiles[1].w[6] & BRIGHT_FLAGS) == BRIGHT_FLAGS,
             ("frame %0d tile 1 at I = BRIGHT_THR: AREA_B %0d AREA_SAT %0d PEAK %0d FFLAGS 0x%08x", k,
              feature(tiles[1], S_AREA_B), feature(tiles[1], S_AREA_SAT), feature(tiles[1], S_PEAK), tiles[1].w[6]))
    end
    closing_checks();
  endtask

  // ROUNDING TIES
  // Tiles of N = 2^18 with an odd first moment put CX and CY exactly half
  // way between two LSBs (CX = M10 / 2 LSB at T = 64), both next to an even
  // and next to an odd value. The next frame moves the moments so that DCX
  // and DCY are negative ties. Every result is computed here by exact
  // integer rounding, ties to even, which neither truncation nor rounding
  // half up reproduces on these tiles.
  function hbd_frame tie_frame(int extra[2][3]);
    hbd_frame f = new(128, 64);
    for (int j = 0; j < 2; j++) begin
      for (int y = 0; y < 64; y++) f.pix[y * 128 + 64 * j] = 16'd4095;
      f.pix[1 * 128 + 64 * j + 1] += 16'(extra[j][0]);
      f.pix[0 * 128 + 64 * j + 1] += 16'(extra[j][1]);
      f.pix[0 * 128 + 64 * j + 2] += 16'(extra[j][2]);
    end
    return f;
  endfunction

  task rules3_round_ties();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    // pixels (1, 1), (1, 0) and (2, 0) of each tile, 64 in all
    int extra[2][2][3] = '{'{'{63, 0, 1}, '{61, 0, 3}}, '{'{0, 64, 0}, '{0, 64, 0}}};
    longint m10[2][2];
    longint m01[2][2];
    longint n = 64 * 4095 + 64;
    int tags[2];
    int ties = 0;

    for (int k = 0; k < 2; k++)
      for (int j = 0; j < 2; j++) begin
        m10[k][j] = extra[k][j][0] + extra[k][j][1] + 2 * extra[k][j][2];
        m01[k][j] = 4095 * 2016 + extra[k][j][0];
      end

    bring_up();
    load(IMAGE_A, e.image);
    write_grid(grid(128, 64, 6, 0, 0, 2, 1));
    write_levels(0, full_scale(), full_scale());
    write_case_thresholds(e);
    write_decision(1, 1, 2, 4);
    apply(32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
    for (int k = 0; k < 2; k++) tags[k] = send_frame(tie_frame(extra[k]), back_to_back(300));
    settle();
    drain(200000);
    `CHECK(n == 1 << 18, ("tie tiles hold %0d, not 2^18", n))
    for (int k = 0; k < 2; k++) begin
      records_t tiles = frame_records(frame_number(tags[k]), 1);
      `CHECK(tiles.size() == 2, ("tie frame %0d: %0d tile records", k, tiles.size()))
      foreach (tiles[i]) begin
        int j = rec_tile(tiles[i]);
        // At N = 2^18 and T = 64, CX = M10 * 2^17 / N = M10 / 2 LSB, and
        // DCX = (M10 - M10_prev) / 2 LSB.
        longint cx = rne_div(m10[k][j], 2);
        longint cy = rne_div(m01[k][j], 2);
        longint dcx = k == 0 ? 0 : rne_div(m10[1][j] - m10[0][j], 2);
        longint dcy = k == 0 ? 0 : rne_div(m01[1][j] - m01[0][j], 2);
        `CHECK(feature(tiles[i], S_CX) == cx && feature(tiles[i], S_CY) == cy && feature(tiles[i], S_DCX) == dcx &&
               feature(tiles[i], S_DCY) == dcy,
               ("tie frame %0d tile %0d: CX %0d CY %0d DCX %0d DCY %0d, expected %0d %0d %0d %0d", k, j,
                feature(tiles[i], S_CX), feature(tiles[i], S_CY), feature(tiles[i], S_DCX), feature(tiles[i], S_DCY),
                cx, cy, dcx, dcy))
        ties += (m10[k][j] % 2 != 0) + (m01[k][j] % 2 != 0);
        if (k == 1) ties += ((m10[1][j] - m10[0][j]) % 2 != 0) + ((m01[1][j] - m01[0][j]) % 2 != 0);
      end
    end
    `CHECK(ties == 8, ("%0d of the checked values are ties, 8 planned", ties))
    closing_checks();
  endtask

endclass

// APPLY STEP OF THE HISTORY TEST
class hbd_rules3_step;
  string what;
  bit flagged;
  int unsigned offset[$];
  int unsigned value[$];

  function new(string what, bit flagged);
    this.what = what;
    this.flagged = flagged;
  endfunction

  function void set(int unsigned at, longint unsigned v);
    offset.push_back(at);
    value.push_back(32'(v));
  endfunction
endclass
