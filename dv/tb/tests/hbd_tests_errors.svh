typedef class hbd_errors_inject_seen;
typedef class hbd_errors_slot_expect;
typedef class hbd_errors_ecc_seen;
typedef class hbd_errors_pixel_flags;

class hbd_tests_errors extends hbd_tests_base;

  // MEMORY MAP
  localparam int unsigned NEAR_BOUNDARY = 32'hFC0;  // four beats below a 4 KB boundary
  localparam int HOLD_B = 4;

  // RESPONSES
  localparam int OKAY = 0;
  localparam int EXOKAY = 1;
  localparam int SLVERR = 2;
  localparam int DECERR = 3;

  // INJECTION READ ERRORS
  localparam int unsigned READ_FRAMES = 3;
  localparam int unsigned READ_TILES = 4;
  localparam int unsigned VECTOR_BYTES = 128;
  localparam int unsigned FRAME_BYTES = VECTOR_BYTES * READ_TILES;
  localparam int unsigned READ_BASE = INJECT + NEAR_BOUNDARY;
  localparam int unsigned READ_BYTES = FRAME_BYTES * READ_FRAMES;

  // WRITE ERRORS
  localparam int unsigned WRITE_SLOTS = 4;

  // ECC ERRORS
  localparam int ECC_TILES = 4;

  typedef struct {
    string what;
    int unsigned addr;
    int beat;  // its place in the burst
  } place_t;
  typedef place_t places_t[$];

  typedef struct {
    int unsigned accepted, shorts, longs, missing, stray, number;
  } counts_t;

  typedef struct {
    string what;
    int header_word;  // -1 for none
    int unsigned header_value;
    bit reseal;
    int flip;         // byte flipped after sealing, -1 for none
    longint length;   // MODEL_LEN, -1 for the image size
    int cause;
  } trial_t;

  function string resp_name(int resp);
    case (resp & 3)
      0: return "OKAY";
      1: return "EXOKAY";
      2: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function new();
    timestamp_load = 64'h0000_0004_0003_0000;
  endfunction

  // SOFTWARE STEPS
  task busy(int status_bit, output bit set);
    int unsigned status;
    rd_raw(REG_STATUS, status);
    set = (status & (32'd1 << status_bit)) != 0;
  endtask

  // Skips the read once ok is false, so a chain of calls stops reading at
  // the first mismatch like a short-circuit &&.
  task rd_match(inout bit ok, input int unsigned addr, input int unsigned mask, input int unsigned want);
    int unsigned value;
    if (!ok) return;
    rd_value(addr, value);
    ok = (value & mask) == want;
  endtask

  task wait_inject();
    longint unsigned start = now();
    bit active;
    wait_cycles(16);
    forever begin
      busy(STAT_INJ_ACTIVE, active);
      if (!active) break;
      if (now() - start > 2000000) begin
        check(0, $sformatf("injection still active after %0d cycles", now() - start));
        return;
      end
      wait_cycles(64);
    end
    hbd_ref_inject_done(model(), last_access_edge());
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);
    rd(REG_INJ_STATUS);
  endtask

  // The case's set with k = n = 1. A non-zero thr replaces every class threshold.
  task write_set(hbd_case c, hbd_ensemble e, int unsigned thr = 0, int unsigned record_mode = 2);
    wr(REG_FRAME_W, c.width);
    wr(REG_FRAME_H, c.height);
    wr(REG_TILE_LOG2, c.value("tile_log2"));
    wr(REG_GRID_X0, c.value("grid_x0"));
    wr(REG_GRID_Y0, c.value("grid_y0"));
    wr(REG_TILES_X, c.value("tiles_x"));
    wr(REG_TILES_Y, c.value("tiles_y"));
    wr(REG_PEDESTAL, c.value("pedestal"));
    wr(REG_SAT_LEVEL, c.value("sat_level"));
    wr(REG_BRIGHT_THR, c.value("bright_thr"));
    for (int i = 0; i < 4; i++) wr(REG_CLASS_THR0 + 4 * i, thr != 0 ? thr : e.thr[i]);
    wr(REG_PERSIST, 32'd1 << PERSIST_K_LSB | 32'd1 << PERSIST_N_LSB);
    wr(REG_RECORD_MODE, record_mode);
    wr(REG_TRIG_WIDTH, 4);
  endtask

  task start_case(hbd_case c, hbd_ensemble e, int unsigned thr = 0, int unsigned record_mode = 2);
    load(IMAGE_A, e.image);
    write_set(c, e, thr, record_mode);
    wr(REG_CTRL, 32'd1 << CTRL_APPLY | 32'd1 << CTRL_SWAP | 32'd1 << CTRL_HIST_CLR);
  endtask

  function int scene_frames(hbd_case c);
    int n = 0;
    foreach (c.frame_kind[i]) n += c.frame_kind[i] == "scene";
    return n;
  endfunction

  // Beats of a frame's first lines (every line for -1), tuser on the first
  // beat and tlast at each line end
  function beats_t frame_beats(hbd_frame f, int lines);
    beats_t out;
    int h = lines < 0 ? f.h : lines;
    for (int y = 0; y < h; y++)
      for (int b = 0; b < f.w / 4; b++) begin
        beat_t x;
        x.data = 0;
        for (int k = 0; k < 4; k++)
          x.data |= longint'(f.pix[y * f.w + 4 * b + k]) << (16 * k);
        x.user = y == 0 && b == 0;
        x.last = b == f.w / 4 - 1;
        out.push_back(x);
      end
    return out;
  endfunction

  function beats_t first_beats(beats_t beats, int count);
    return beats[0:count-1];
  endfunction

  static function int rec_type(record_t r);
    return r.w[0] & 'hFF;
  endfunction

  static function int rec_tile(record_t r);
    return (r.w[0] >> 16) & 'h3F;
  endfunction

  static function int unsigned rec_flags(record_t r);
    return (r.w[0] >> 8) & 'hFF;
  endfunction

  function int bank_state(int unsigned status, int bank);
    return (status >> (STAT_BANK0_LSB + 4 * bank)) & 7;
  endfunction

  task closing_checks();
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                             REG_FRAME_NUM, REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_WR, REG_RING_RD,
                             REG_REC_INFLIGHT, REG_ECC_INJ};
    closing_sequence(regs, 1);
  endtask

  // MODEL IMAGES
  function int unsigned body_words();
    return build.trees * ((2 << build.depth) - 1);
  endfunction

  function int unsigned ecc_fault(int bit_a, int bit_b);
    int unsigned v = bit_a << ECC_INJ_A_LSB | 32'd1 << ECC_INJ_ARM;
    if (bit_b >= 0) v |= bit_b << ECC_INJ_B_LSB | 32'd1 << ECC_INJ_DOUBLE;
    return v;
  endfunction

  // READ BURSTS
  // Bursts logged since the last clear that lie inside [base, base + bytes)
  function read_bursts_t bursts_in(int unsigned base, int unsigned bytes);
    read_bursts_t all = read_bursts();
    read_bursts_t out;
    foreach (all[i])
      if (all[i].addr >= base && all[i].addr < base + bytes) out.push_back(all[i]);
    return out;
  endfunction

  // Beat addresses at named places of the bursts a clean read made: the
  // first or last beat of the first, a middle or the last burst, and a beat
  // in the middle of a middle burst
  function places_t burst_places(read_bursts_t bursts);
    places_t out;
    read_burst_t first, middle, last;
    if (bursts.size() == 0) begin
      check(0, "no read burst logged for the clean read");
      return out;
    end
    first = bursts[0];
    middle = bursts[bursts.size() / 2];
    last = bursts[bursts.size() - 1];
    out.push_back(place_t'{"first beat of the first burst", first.addr, 0});
    out.push_back(place_t'{"last beat of the first burst", first.addr + 16 * (first.beats - 1), first.beats - 1});
    out.push_back(place_t'{"first beat of a middle burst", middle.addr, 0});
    out.push_back(place_t'{"middle beat of a middle burst", middle.addr + 16 * (middle.beats / 2), middle.beats / 2});
    out.push_back(place_t'{"last beat of a middle burst", middle.addr + 16 * (middle.beats - 1), middle.beats - 1});
    out.push_back(place_t'{"first beat of the last burst", last.addr, 0});
    out.push_back(place_t'{"last beat of the last burst", last.addr + 16 * (last.beats - 1), last.beats - 1});
    return out;
  endfunction

  // The error was answered once, at the planned address and place
  function void check_served(string what, place_t p, int resp);
    error_beats_t served = error_beats_served();
    bit found = 0;
    foreach (served[i])
      if (served[i].addr == p.addr) begin
        `CHECK(!found && served[i].beat == p.beat && served[i].resp == resp,
               ("%s: %s answered as beat %0d of a %0d-beat burst, beat %0d planned", what,
                resp_name(served[i].resp), served[i].beat, served[i].beats, p.beat));
        found = 1;
      end
    `CHECK(found, ("%s: the error beat at 0x%08x was never read", what, p.addr));
  endfunction

  // LOADER READ ERRORS
  // An image is loaded from a 4 KB aligned base and from one four beats
  // below a 4 KB boundary. The clean load at each base gives the bursts of
  // the read master, and every later load of the image places one error beat
  // at a named place of them, once with SLVERR, once with DECERR and some
  // with EXOKAY. Each load must fail with cause 6 and leave the target bank
  // EMPTY with LOAD_ERR alone raised while the LIVE bank goes on scoring, and
  // a clean load must still succeed afterwards.
  task errors_load_read();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble live = c.ens[0];
    bytes_t good = c.ens[1].image;
    int unsigned size = good.size();
    int scenes = scene_frames(c);
    int unsigned bases[2] = '{IMAGE_B, IMAGE_B + NEAR_BOUNDARY};
    int n;
    int unsigned errors, oks;
    bit ok;

    bring_up();
    start_case(c, live);
    void'(send_frame(c.frames[0], traffic()));
    settle();

    n = 1;
    rd_value(REG_CNT_LOADS_ERR, errors);
    rd_value(REG_CNT_LOADS_OK, oks);
    foreach (bases[k]) begin
      int unsigned base = bases[k];
      read_bursts_t bursts;
      places_t places;
      int unsigned beats;
      int trial;

      read_log_clear();
      load(base, good);
      oks++;
      ok = 1;
      rd_match(ok, REG_CNT_LOADS_OK, '1, oks);
      rd_match(ok, REG_LOAD_STATUS, 'hF, 0);
      `CHECK(ok, ("clean load from 0x%08x did not succeed", base));
      bursts = bursts_in(base, size);
      beats = 0;
      foreach (bursts[i]) beats += bursts[i].beats;
      info($sformatf("load from 0x%08x: %0d read bursts, %0d beats", base, bursts.size(), beats));
      `CHECK(beats * 16 >= size, ("load from 0x%08x read %0d beats of a %0d-byte image", base, beats, size));

      trial = 0;
      places = burst_places(bursts);
      foreach (places[i]) begin
        place_t p = places[i];
        int resps[3] = '{SLVERR, DECERR, EXOKAY};
        foreach (resps[j]) begin
          int resp = resps[j];
          string what;
          int unsigned status, irq, banks;
          if (resp == EXOKAY && trial % 3 != 0) continue;
          trial++;
          what = $sformatf("load from 0x%08x, %s on the %s (image beat %0d)", base, resp_name(resp), p.what,
                           (p.addr - base) / 16);
          mem_error_resp(p.addr, 16, resp);
          wr(REG_IRQ_STATUS, 32'd1 << IRQ_LOAD_ERR | 32'd1 << IRQ_LOAD_DONE);
          read_log_clear();
          load(base, good);
          mem_error_resp(p.addr, 16, OKAY);
          errors++;
          check_served(what, p, resp);

          rd_value(REG_LOAD_STATUS, status);
          rd_value(REG_IRQ_STATUS, irq);
          rd_value(REG_STATUS, banks);
          `CHECK((status & 'hF) == 6 && ((status >> LOAD_BANK_BIT) & 1) == 1,
                 ("%s: LOAD_STATUS 0x%03x, cause 6 in bank 1 expected", what, status));
          ok = 1;
          rd_match(ok, REG_CNT_LOADS_ERR, '1, errors);
          rd_match(ok, REG_CNT_LOADS_OK, '1, oks);
          `CHECK(ok, ("%s: CNT_LOADS_ERR or CNT_LOADS_OK off", what));
          `CHECK((irq & (32'd1 << IRQ_LOAD_ERR)) != 0 && (irq & (32'd1 << IRQ_LOAD_DONE)) == 0,
                 ("%s: IRQ_STATUS 0x%04x, LOAD_ERR alone expected", what, irq));
          ok = bank_state(banks, 0) == 3 && bank_state(banks, 1) == 0;
          rd_match(ok, REG_MODEL_ID1, '1, 0);
          `CHECK(ok, ("%s: STATUS 0x%08x, bank 0 LIVE and bank 1 EMPTY expected", what, banks));
          if (trial % 4 == 0) begin
            void'(send_frame(c.frames[n % scenes], back_to_back(200)));
            n++;
            settle();
          end
        end
      end

      // the master still serves loads after the errors
      load(base, good);
      oks++;
      ok = 1;
      rd_match(ok, REG_LOAD_STATUS, 'hF, 0);
      rd_match(ok, REG_MODEL_ID1, '1, c.ens[1].model_id);
      `CHECK(ok, ("clean load from 0x%08x after the read errors failed", base));
    end

    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[n % scenes], traffic()));
    closing_checks();
    ok = 1;
    rd_match(ok, REG_MODEL_ID1, '1, c.ens[1].model_id);
    `CHECK(ok, ("bank 1 not LIVE with model %0d after the read errors", c.ens[1].model_id));
  endtask

  // INJECTOR READ ERRORS
  // One injection of three frames of four vectors from four beats below a
  // 4 KB boundary, with an error beat at fail_addr when resp is not OKAY.
  // The outcome is checked from the read error rules beside the model.
  task inject_read_run(string what, int unsigned fail_addr, int resp, bit has_place, place_t place,
                       hbd_errors_inject_seen seen);
    int unsigned injected, offset, failing, whole, decided, status, irq, value, limit;
    read_bursts_t bursts;

    rd_value(REG_FRAME_NUM, value);
    seen.first_frame = value + 1;
    seen.clear();
    rd_value(REG_CNT_INJECTED, injected);
    if (resp != 0) mem_error_resp(fail_addr, 16, resp);
    wr(REG_IRQ_STATUS, 32'd1 << IRQ_INJ_ERR | 32'd1 << IRQ_INJ_DONE);
    read_log_clear();
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);
    if (resp != 0) mem_error_resp(fail_addr, 16, OKAY);
    if (has_place) check_served(what, place, resp);

    // expected outcome by the rules
    offset = resp != 0 ? fail_addr - READ_BASE : READ_BYTES;
    failing = offset / FRAME_BYTES;  // frame of the failing beat, READ_FRAMES when none fails
    whole = (offset % FRAME_BYTES) / VECTOR_BYTES;
    decided = failing < READ_FRAMES ? failing : READ_FRAMES;
    rd_value(REG_INJ_STATUS, status);
    rd_value(REG_IRQ_STATUS, irq);
    `CHECK((status & 'hFFFF) == decided && ((status >> INJ_ERR_BIT) & 1) == (resp != 0 ? 1 : 0),
           ("%s: INJ_STATUS 0x%08x, %0d frames decided and ERR %0d expected", what, status, decided,
            resp != 0 ? 1 : 0));
    rd_value(REG_CNT_INJECTED, value);
    `CHECK(value == injected + decided, ("%s: CNT_INJECTED did not rise by %0d", what, decided));
    `CHECK((irq & (32'd1 << IRQ_INJ_DONE)) != 0 && ((irq >> IRQ_INJ_ERR) & 1) == (resp != 0 ? 1 : 0),
           ("%s: IRQ_STATUS 0x%04x", what, irq));
    for (int unsigned f = 0; f < READ_FRAMES; f++) begin
      int unsigned number = seen.first_frame + f;
      int unsigned want_tiles = f < failing ? READ_TILES : f == failing ? whole : 0;
      bit want_frame = f < failing;
      int unsigned got_tiles = seen.tiles_of(number);
      bit got_frame = seen.frames.exists(number);
      `CHECK(got_tiles == want_tiles && got_frame == want_frame,
             ("%s: injected frame %0d has %0d tile records and %s frame record, %0d and %s expected", what, f,
              got_tiles, got_frame ? string'("a") : string'("no"), want_tiles, want_frame ? string'("one") : string'("none")));
    end
    limit = READ_BASE + FRAME_BYTES * (failing < READ_FRAMES ? failing + 1 : READ_FRAMES);
    bursts = read_bursts();
    foreach (bursts[i])
      if (bursts[i].addr >= READ_BASE && bursts[i].addr < READ_BASE + READ_BYTES)
        `CHECK(bursts[i].addr + 16 * bursts[i].beats <= limit,
               ("%s: burst at 0x%08x of %0d beats reads past the failing frame, which ends at 0x%08x", what,
                bursts[i].addr, bursts[i].beats, limit));
  endtask

  // The clean injection gives its read bursts, and each later injection
  // places an error beat at a named place of them, once with SLVERR, once
  // with DECERR and some with EXOKAY. Frames before the failing one are
  // decided, the vectors of the failing frame read completely before the
  // beat get tile records and the rest none, the failing frame gets no frame
  // record, INJ_STATUS holds ERR and the decided count, INJ_ERR and INJ_DONE
  // are raised, and no beat past the failing frame is read. Then a load and
  // an injection share the master with an error in one of them.
  task errors_inject_read();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    bytes_t vectors;
    hbd_errors_inject_seen seen = new();
    read_bursts_t bursts;
    places_t places;
    place_t none;
    int trial;
    int unsigned vector_end, value;
    bytes_t image;

    bring_up();
    start_case(c, c.ens[0]);
    void'(send_frame(c.frames[0], traffic()));
    settle();
    vectors = new[READ_BYTES];
    foreach (vectors[i]) vectors[i] = c.inject[i];
    mem_put(READ_BASE, vectors);
    wr(REG_INJ_ADDR, READ_BASE);
    wr(REG_INJ_FRAMES, READ_FRAMES);
    wr(REG_INJ_TILES, READ_TILES);
    on_record(seen);

    inject_read_run("clean injection", 0, OKAY, 0, none, seen);
    bursts = bursts_in(READ_BASE, READ_BYTES);
    info($sformatf("injection from 0x%08x: %0d read bursts", READ_BASE, bursts.size()));
    trial = 0;
    places = burst_places(bursts);
    foreach (places[i]) begin
      int resps[3] = '{SLVERR, DECERR, EXOKAY};
      foreach (resps[j]) begin
        int resp = resps[j];
        string what;
        if (resp == EXOKAY && trial % 3 != 0) continue;
        trial++;
        what = $sformatf("%s on the %s (injection beat %0d)", resp_name(resp), places[i].what,
                         (places[i].addr - READ_BASE) / 16);
        inject_read_run(what, places[i].addr, resp, 1, places[i], seen);
        void'(send_frame(c.frames[trial % scenes], back_to_back(200)));
        settle();
      end
    end

    // DECERR on the last beat of a vector in the middle frame
    vector_end = READ_BASE + FRAME_BYTES + 2 * VECTOR_BYTES + 7 * 16;
    inject_read_run("DECERR on the last beat of vector 2 of frame 1", vector_end, DECERR, 0, none, seen);

    // load and injection at once, an error in one of them
    image = c.ens[1].image;
    mem_put(IMAGE_B, image);
    wr(REG_MODEL_ADDR, IMAGE_B);
    wr(REG_MODEL_LEN, image.size());
    for (int failing_load = 0; failing_load < 2; failing_load++) begin
      int unsigned fail = failing_load != 0 ? IMAGE_B + 16 * 300 : READ_BASE + FRAME_BYTES + 16 * 9;
      bit loading = 1, injecting = 1;
      longint unsigned start;
      int unsigned cause, status, frames_done;
      string side = failing_load != 0 ? string'("load") : string'("injection");

      mem_error_resp(fail, 16, failing_load != 0 ? DECERR : SLVERR);
      rd_value(REG_FRAME_NUM, value);
      seen.first_frame = value + 1;
      seen.clear();
      wr(REG_CTRL, 32'd1 << CTRL_LOAD | 32'd1 << CTRL_INJECT);
      start = now();
      while ((loading || injecting) && now() - start < 2000000) begin
        int unsigned st;
        wait_cycles(32);
        rd_raw(REG_STATUS, st);
        if (loading && (st & (32'd1 << STAT_LOAD_BUSY)) == 0) begin
          hbd_ref_load_done(model(), last_access_edge());
          loading = 0;
        end
        if (injecting && (st & (32'd1 << STAT_INJ_ACTIVE)) == 0) begin
          hbd_ref_inject_done(model(), last_access_edge());
          injecting = 0;
        end
      end
      `CHECK(!loading && !injecting, ("load or injection still running after %0d cycles", now() - start));
      settle();
      drain(200000);
      mem_error_resp(fail, 16, OKAY);
      rd_value(REG_LOAD_STATUS, cause);
      cause &= 'hF;
      rd_value(REG_INJ_STATUS, status);
      frames_done = failing_load != 0 ? READ_FRAMES : 1;
      `CHECK(cause == (failing_load != 0 ? 6 : 0), ("%s error beside the other: load cause %0d", side, cause));
      `CHECK((status & 'hFFFF) == frames_done && ((status >> INJ_ERR_BIT) & 1) == (failing_load != 0 ? 0 : 1),
             ("%s error beside the other: INJ_STATUS 0x%08x", side, status));
      `CHECK(seen.frames.num() == frames_done,
             ("%s error beside the other: %0d injected frame records, %0d expected", side, seen.frames.num(),
              frames_done));
      rd(REG_MODEL_ID1);
      rd(REG_STATUS);
    end
    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // WRITE ERRORS ON RECORDS
  // One frame whose record gets resp, or is dropped as overflow. A response
  // planned for a dropped record stays planned for the next burst.
  task write_frame(int resp, bit dropped, string what, hbd_case c, hbd_errors_slot_expect plan,
                   inout int n, inout int unsigned failed, inout int unsigned overflow);
    longint unsigned burst = writes_seen() + 1;
    int unsigned okay_before, irq, wrp, made, written_count, inflight;
    bit fails, written, ok;

    if (resp != OKAY) fail_write_resp(burst, resp);
    wr(REG_IRQ_STATUS, 32'd1 << IRQ_REC_ERR | 32'd1 << IRQ_REC_DONE | 32'd1 << IRQ_REC_OVF);
    okay_before = plan.okay;
    void'(send_frame(c.frames[n % scene_frames(c)], back_to_back(100)));
    n++;
    settle();
    drain(200000);
    wait_cycles(400);
    fails = resp != OKAY && !dropped;
    if (fails) failed++;
    if (dropped) overflow++;
    rd_value(REG_IRQ_STATUS, irq);
    rd_value(REG_RING_WR, wrp);
    ok = 1;
    rd_match(ok, REG_CNT_REC_FAILED, '1, failed);
    rd_match(ok, REG_CNT_REC_OVERFLOW, '1, overflow);
    `CHECK(ok, ("%s: CNT_REC_FAILED or CNT_REC_OVERFLOW off", what));
    `CHECK(wrp == plan.okay % WRITE_SLOTS, ("%s: RING_WR %0d, %0d expected", what, wrp, plan.okay % WRITE_SLOTS));
    written = plan.okay != okay_before;
    `CHECK(written == (!dropped && resp == OKAY), ("%s: record %s", what, written ? string'("written") : string'("not written")));
    `CHECK((((irq >> IRQ_REC_ERR) & 1) != 0) == fails && (((irq >> IRQ_REC_OVF) & 1) != 0) == dropped &&
           (((irq >> IRQ_REC_DONE) & 1) != 0) == written,
           ("%s: IRQ_STATUS 0x%04x", what, irq));
    rd_value(REG_CNT_REC_MADE, made);
    rd_value(REG_CNT_REC_WRITTEN, written_count);
    rd_value(REG_REC_INFLIGHT, inflight);
    `CHECK(made == written_count + overflow + failed + inflight,
           ("%s: CNT_REC_MADE %0d against %0d + %0d + %0d + %0d", what, made, written_count, overflow, failed,
            inflight));
  endtask

  // Frame records alone (mode 1), one a frame and each written long before
  // the next is made, go into a ring of four slots, which holds three
  // records. With no reader the last free slot takes an SLVERR and then a
  // DECERR before a record lands there, and the ring then fills so the next
  // record is dropped. With a reader running, errors land on the last slot
  // and on slot 0 after the wrap. Then every record of a mode 2 frame fails.
  // Each record's slot and every counter are checked against the rules
  // beside the model: the write pointer moves only on OKAY, and a failed
  // record's slot takes the next record.
  task errors_write();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int scenes = scene_frames(c);
    hbd_errors_slot_expect plan = new();
    int unsigned failed, overflow, count;
    int n, tiles;
    longint unsigned first;
    bit ok;

    bring_up(0);
    ring_setup(RING, WRITE_SLOTS);
    start_case(c, e, ALWAYS_HIT, 1);
    plan.slots = WRITE_SLOTS;
    on_record(plan);

    rd_value(REG_CNT_REC_FAILED, failed);
    rd_value(REG_CNT_REC_OVERFLOW, overflow);
    n = 0;

    // ring filling with no reader
    write_frame(OKAY, 0, "slot 0", c, plan, n, failed, overflow);
    write_frame(OKAY, 0, "slot 1", c, plan, n, failed, overflow);
    write_frame(SLVERR, 0, "SLVERR on the last free slot", c, plan, n, failed, overflow);
    write_frame(DECERR, 0, "DECERR on the last free slot again", c, plan, n, failed, overflow);
    write_frame(OKAY, 0, "the last free slot written", c, plan, n, failed, overflow);
    write_frame(OKAY, 1, "ring full", c, plan, n, failed, overflow);
    write_frame(DECERR, 1, "ring full with an error planned", c, plan, n, failed, overflow);

    // a reader frees the slots, and errors meet the wrap
    ring_reader(150);
    write_frame(DECERR, 0, "DECERR on the last slot", c, plan, n, failed, overflow);
    write_frame(OKAY, 0, "the last slot written", c, plan, n, failed, overflow);
    write_frame(SLVERR, 0, "SLVERR on slot 0 after the wrap", c, plan, n, failed, overflow);
    write_frame(EXOKAY, 0, "EXOKAY on slot 0 after the wrap", c, plan, n, failed, overflow);
    write_frame(OKAY, 0, "slot 0 written after the wrap", c, plan, n, failed, overflow);

    // Every record of a mode 2 frame fails. The large ring keeps the band's
    // records clear of overflow, whose timing the ports do not show.
    ring_setup(RING, RING_SLOTS);
    plan.slots = RING_SLOTS;
    plan.okay = 0;
    tiles = c.value("tiles_x") * c.value("tiles_y");
    write_set(c, e, ALWAYS_HIT, 2);
    ctrl(CTRL_APPLY);
    first = writes_seen() + 1;
    for (int i = 0; i <= tiles; i++) fail_write_resp(first + i, i % 2 != 0 ? DECERR : SLVERR);
    void'(send_frame(c.frames[n % scenes], traffic()));
    n++;
    settle();
    drain(200000);
    wait_cycles(400);
    failed += tiles + 1;
    rd_value(REG_CNT_REC_FAILED, count);
    ok = count == failed;
    rd_match(ok, REG_RING_WR, '1, 0);
    `CHECK(ok, ("every record of a frame failing: CNT_REC_FAILED %0d, %0d expected", count, failed));
    void'(send_frame(c.frames[n % scenes], traffic()));
    n++;
    closing_checks();
    `CHECK(plan.failed == failed, ("%0d failed responses seen, %0d planned", plan.failed, failed));
  endtask

  // MALFORMED PIXEL STREAMS
  task stream_counts(output counts_t counts);
    rd_value(REG_CNT_ACCEPTED, counts.accepted);
    rd_value(REG_CNT_SHORT, counts.shorts);
    rd_value(REG_CNT_LONG, counts.longs);
    rd_value(REG_CNT_MISSING, counts.missing);
    rd_value(REG_CNT_STRAY, counts.stray);
    rd_value(REG_FRAME_NUM, counts.number);
  endtask

  task stream_step(string what, inout counts_t want, input int accepted, input int shorts, input int longs,
                   input int missing, input int stray, input int starts);
    counts_t got;
    settle();
    drain(200000);
    want.accepted += accepted;
    want.shorts += shorts;
    want.longs += longs;
    want.missing += missing;
    want.stray += stray;
    want.number += starts;
    stream_counts(got);
    `CHECK(got.accepted == want.accepted && got.shorts == want.shorts && got.longs == want.longs &&
           got.missing == want.missing && got.stray == want.stray && got.number == want.number,
           ("%s: accepted %0d short %0d long %0d missing %0d stray %0d frame %0d, expected %0d %0d %0d %0d %0d %0d",
            what, got.accepted, got.shorts, got.longs, got.missing, got.stray, got.number, want.accepted,
            want.shorts, want.longs, want.missing, want.stray, want.number));
  endtask

  // Every frame hits, so an accepted frame triggers and a discarded one
  // never does. Each glitch is followed by a clean frame, and the counters
  // are checked against the ingress rules after every step.
  task errors_stream();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    int beats = c.width / 4;
    int tile = 1 << c.value("tile_log2");
    counts_t want;

    bring_up();
    start_case(c, c.ens[0], ALWAYS_HIT);
    void'(send_frame(c.frames[0 % scenes], traffic()));
    settle();
    stream_counts(want);

    // tuser in the middle of a middle line, the old line going on to its tlast
    begin
      beats_t b = first_beats(frame_beats(c.frames[1 % scenes], tile + 6), beats * (tile + 5) + 9);
      beats_t rest = frame_beats(c.frames[2 % scenes], tile + 8);
      b[beats * (tile + 5) + 7].user = 1;
      for (int i = beats * (tile + 5) + 9; i < rest.size(); i++) b.push_back(rest[i]);
      void'(send_beats(b, back_to_back(200)));
      void'(send_frame(c.frames[3 % scenes], traffic()));
      // line 0 of the new frame ends at the old line's tlast, and the lines after it are stray
      stream_step("tuser in mid-line, the old line going on", want, 1, 1, 0, 1, 2 * beats, 3);
    end

    // tuser in the middle of a middle line, starting a whole frame there
    begin
      beats_t b = first_beats(frame_beats(c.frames[4 % scenes], tile + 6), beats * (tile + 5) + 11);
      beats_t whole = frame_beats(c.frames[5 % scenes], -1);
      foreach (whole[i]) b.push_back(whole[i]);
      void'(send_beats(b, back_to_back(300)));
      stream_step("tuser in mid-line starting a whole frame", want, 1, 0, 0, 1, 0, 2);
    end

    // the last line missing, a long pause, then the next frame
    begin
      stream_opts_t o = back_to_back(4 * build.latency);
      int unsigned status;
      o.lines = c.height - 1;
      void'(send_frame(c.frames[6 % scenes], o));
      wait_stream();
      rd_value(REG_STATUS, status);
      `CHECK((status & (32'd1 << STAT_IN_FRAME)) != 0,
             ("STATUS 0x%08x: frame without its last line not open", status));
      void'(send_frame(c.frames[7 % scenes], traffic()));
      stream_step("last line missing", want, 1, 0, 0, 1, 0, 2);
    end

    // the last beat of the frame missing, with no tlast on the beat before it
    begin
      beats_t b = frame_beats(c.frames[0 % scenes], -1);
      void'(b.pop_back());
      void'(send_beats(b, back_to_back(300)));
      void'(send_frame(c.frames[1 % scenes], traffic()));
      stream_step("last beat missing", want, 1, 0, 0, 1, 0, 2);
    end

    // the last line one beat long
    begin
      stream_opts_t o = back_to_back(200);
      o.long_line = c.height - 1;
      o.long_extra = 1;
      void'(send_frame(c.frames[2 % scenes], o));
      void'(send_frame(c.frames[3 % scenes], traffic()));
      stream_step("last line one beat long", want, 1, 0, 1, 0, 1, 2);
    end

    // tlast one beat early on the last line, and on beat 0 of a middle line
    begin
      stream_opts_t o = back_to_back(200);
      o.short_line = c.height - 1;
      o.short_beat = beats - 2;
      void'(send_frame(c.frames[4 % scenes], o));
      o.short_line = c.height / 2 + 1;
      o.short_beat = 0;
      o.lines = c.height / 2 + 4;
      void'(send_frame(c.frames[5 % scenes], o));
      void'(send_frame(c.frames[6 % scenes], traffic()));
      stream_step("tlast one beat early on the last line and on beat 0 of a middle line", want, 1, 2, 0, 0,
                  2 * beats, 3);
    end

    // tvalid low for longer than L in the middle of the last band's line and
    // before the frame's last beat
    begin
      beats_t b = frame_beats(c.frames[7 % scenes], -1);
      int middle = beats * (c.height - tile / 2) + beats / 2;
      beats_t part1 = b[0:middle-1];
      beats_t part2 = b[middle:b.size()-2];
      beats_t part3 = b[b.size()-1:b.size()-1];
      longint unsigned triggers_before = triggers_expected();
      void'(send_beats(part1, back_to_back(0)));
      send_idle(3 * build.latency);
      void'(send_beats(part2, back_to_back(0)));
      send_idle(2 * build.latency);
      void'(send_beats(part3, back_to_back(300)));
      stream_step("long tvalid gaps", want, 1, 0, 0, 0, 0, 1);
      check(triggers_expected() == triggers_before + 1, "the frame with long tvalid gaps was not expected to trigger");
    end

    void'(send_frame(c.frames[0 % scenes], traffic()));
    closing_checks();
  endtask

  // REGISTER ERRORS
  function hbd_frame cut(hbd_case c, int w);
    hbd_frame f = new(w, c.height);
    for (int y = 0; y < c.height; y++)
      for (int x = 0; x < w; x++) f.pix[y * w + x] = c.frames[1].pix[y * c.width + x];
    return f;
  endfunction

  // PSLVERR on read-only and unlisted offsets with every strobe pattern and
  // address bits 1:0 set, none on a read-write register written with no
  // strobe. Then shadow writes that meet the tuser beat of a frame taking an
  // apply. FRAME_W written on that edge is part of the set, so a frame of the
  // new width is accepted, and one edge later it is not, so the frame is a
  // short line. A write on that edge also makes a refused set valid, and a
  // second CTRL.APPLY while one is pending is taken once.
  task errors_registers();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e = c.ens[0];
    int unsigned read_only[11] = '{REG_ID, REG_STATUS, REG_LOAD_STATUS, REG_FRAME_NUM, REG_RING_WR, REG_TS_LO,
                                   REG_CNT_ACCEPTED, REG_CNT_DECIDED, REG_CNT_TRIG_LATE,
                                   REG_FRAME_W + REG_LIVE_OFS, REG_TRIG_WIDTH + REG_LIVE_OFS};
    int unsigned unlisted[6] = '{'h00C, 'h084, 'h0E0, 'h1FC, 'h250, 'hFFC};
    int unsigned read_only_strobes[4] = '{'h0, 'h1, 'h8, 'hF};
    int unsigned unlisted_strobes[3] = '{'h0, 'h6, 'hF};
    int narrow;
    hbd_frame narrow_frame;
    int unsigned accepted, shorts, refused, value, tiles_x;
    int tag;
    bit ok;

    bring_up();
    start_case(c, e);
    void'(send_frame(c.frames[0], traffic()));
    settle();

    foreach (read_only[i])
      foreach (read_only_strobes[j]) begin
        int unsigned a = read_only[i] | (read_only_strobes[j] & 3);
        wr_ok(a, 32'hFFFF_FFFF, read_only_strobes[j], ok);
        `CHECK(!ok, ("write to read-only 0x%03x with strobes 0x%0x completed without PSLVERR", a,
                     read_only_strobes[j]));
        rd(read_only[i]);
      end
    foreach (unlisted[i])
      foreach (unlisted_strobes[j]) begin
        wr_ok(unlisted[i] | 3, 32'hA5A5_A5A5, unlisted_strobes[j], ok);
        `CHECK(!ok, ("write to unlisted 0x%03x with strobes 0x%0x completed without PSLVERR", unlisted[i] | 3,
                     unlisted_strobes[j]));
        rd(unlisted[i] | 1);
      end
    wr(REG_SCRUB_INT, 0);
    wr_ok(REG_SCRUB_INT, 32'hFFFF_FFFF, 4'h0, ok);
    check(ok, "write to SCRUB_INT with no strobe refused");
    rd_value(REG_SCRUB_INT, value);
    check(value == 0, "write to SCRUB_INT with no strobe changed it");
    wr_ok(REG_CTRL, 32'd1 << CTRL_HIST_CLR, 4'h0, ok);
    check(ok, "write to CTRL with no strobe refused");
    rd_value(REG_STATUS, value);
    check((value & (32'd1 << STAT_HIST_PEND)) == 0, "CTRL written with no strobe requested a history reset");

    // FRAME_W on the tuser edge of the frame that takes the apply
    narrow = c.width / 2;
    narrow_frame = cut(c, narrow);
    wr(REG_TILES_X, narrow >> c.value("tile_log2"));
    ctrl(CTRL_APPLY);
    rd_value(REG_CNT_ACCEPTED, accepted);
    rd_value(REG_CNT_SHORT, shorts);
    tag = send_frame(narrow_frame, back_to_back(300));
    wr_at(REG_FRAME_W, narrow, tag, 0, 0, 0);
    settle();
    ok = 1;
    rd_match(ok, REG_CNT_ACCEPTED, '1, accepted + 1);
    rd_match(ok, REG_CNT_SHORT, '1, shorts);
    `CHECK(ok, ("FRAME_W written on the tuser edge of the applying frame: frame of width %0d not accepted", narrow));
    rd_value(REG_FRAME_W + REG_LIVE_OFS, value);
    check(value == narrow, "FRAME_W written on the tuser edge not applied");

    // one edge later it waits for the next apply
    ctrl(CTRL_APPLY);
    tag = send_frame(narrow_frame, back_to_back(300));
    wr_at(REG_FRAME_W, c.width, tag, 0, 0, 1);
    settle();
    rd_value(REG_FRAME_W + REG_LIVE_OFS, value);
    check(value == narrow, "FRAME_W written after the tuser edge applied");
    rd_value(REG_CNT_ACCEPTED, value);
    `CHECK(value == accepted + 2, ("frame of width %0d after a late FRAME_W write not accepted", narrow));
    ctrl(CTRL_APPLY);
    tag = send_frame(narrow_frame, back_to_back(300));
    settle();
    ok = 1;
    rd_match(ok, REG_CNT_SHORT, '1, shorts + 1);
    rd_match(ok, REG_FRAME_W + REG_LIVE_OFS, '1, c.width);
    `CHECK(ok, ("frame of width %0d under FRAME_W %0d not discarded as a short line", narrow, c.width));

    // a refused set made valid on the tuser edge
    tiles_x = c.value("tiles_x");
    rd_value(REG_CNT_APPLY_REF, refused);
    wr(REG_TILES_X, 9);
    ctrl(CTRL_APPLY);
    ctrl(CTRL_APPLY);
    tag = send_frame(c.frames[2], back_to_back(300));
    wr_at(REG_TILES_X, tiles_x, tag, 0, 0, 0);
    settle();
    rd_value(REG_CNT_APPLY_REF, value);
    check(value == refused, "set made valid on the tuser edge refused");
    rd_value(REG_TILES_X + REG_LIVE_OFS, value);
    check(value == tiles_x, "TILES_X written on the tuser edge not live");
    rd_value(REG_STATUS, value);
    check((value & (32'd1 << STAT_APPLY_PEND)) == 0, "apply still pending after its frame");
    void'(send_frame(c.frames[3], traffic()));
    closing_checks();
  endtask

  // MODEL-IMAGE ERRORS
  function trial_t image_trial(string what, int header_word, int unsigned header_value, bit reseal, int flip,
                         longint length, int cause);
    trial_t t;
    t.what = what;
    t.header_word = header_word;
    t.header_value = header_value;
    t.reseal = reseal;
    t.flip = flip;
    t.length = length;
    t.cause = cause;
    return t;
  endfunction

  // Every header field broken on its own with the CRC made good, including
  // values that meet the rule in their low bits only, the CRC broken in each
  // of its bytes and in the body, and MODEL_LEN at and around its limits.
  // Each reports its cause with bank 1 EMPTY. Images at the limits of every
  // rule load and score, and a fault armed in ECC_INJ stays armed through a
  // load refused for its length and is written by the next good load.
  task errors_image();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble live = c.ens[0];
    bytes_t good = c.ens[1].image;
    int unsigned size = good.size();
    int scenes = scene_frames(c);
    int unsigned trees = build.trees, depth = build.depth;
    int crc = size - 16;
    trial_t trials[$];
    int n, tag;
    int unsigned errors, status, irq, banks, corrected, tiles, raw, value;
    bytes_t limits, four;
    bit ok;

    bring_up();
    start_case(c, live);
    void'(send_frame(c.frames[0], traffic()));
    settle();

    trials.push_back(image_trial("magic 0", 0, 0, 1, -1, -1, 1));
    trials.push_back(image_trial("magic byte-swapped", 0, 32'h4842_444D, 1, -1, -1, 1));
    trials.push_back(image_trial("format 0", 1, 0, 1, -1, -1, 1));
    trials.push_back(image_trial("format 0x80000001", 1, 32'h8000_0001, 1, -1, -1, 1));
    trials.push_back(image_trial("trees 0", 2, 0, 1, -1, -1, 2));
    trials.push_back(image_trial("trees one less", 2, trees - 1, 1, -1, -1, 2));
    trials.push_back(image_trial("trees half", 2, trees / 2, 1, -1, -1, 2));
    trials.push_back(image_trial("trees with bit 16 set", 2, trees | 32'h1_0000, 1, -1, -1, 2));
    trials.push_back(image_trial("depth 0", 3, 0, 1, -1, -1, 2));
    trials.push_back(image_trial("depth one less", 3, depth - 1, 1, -1, -1, 2));
    trials.push_back(image_trial("depth with bit 31 set", 3, depth | 32'h8000_0000, 1, -1, -1, 2));
    trials.push_back(image_trial("classes 0xFFFFFFFF", 4, 32'hFFFF_FFFF, 1, -1, -1, 3));
    trials.push_back(image_trial("classes 0x80000001", 4, 32'h8000_0001, 1, -1, -1, 3));
    trials.push_back(image_trial("base 0 at 2^23", 6, 32'h0080_0000, 1, -1, -1, 3));
    trials.push_back(image_trial("base 1 below -2^23", 7, 32'hFF7F_FFFF, 1, -1, -1, 3));
    trials.push_back(image_trial("base 2 with bit 31 alone", 8, 32'h8000_0000, 1, -1, -1, 3));
    trials.push_back(image_trial("base 3 with bit 24 set", 9, 32'h0100_0000, 1, -1, -1, 3));
    trials.push_back(image_trial("base 3 sign bits mixed", 9, 32'h7F80_0000, 1, -1, -1, 3));
    trials.push_back(image_trial("CRC byte 0", -1, 0, 1, crc, -1, 5));
    trials.push_back(image_trial("CRC byte 1", -1, 0, 1, crc + 1, -1, 5));
    trials.push_back(image_trial("CRC byte 2", -1, 0, 1, crc + 2, -1, 5));
    trials.push_back(image_trial("CRC byte 3", -1, 0, 1, crc + 3, -1, 5));
    trials.push_back(image_trial("last beat bit 127", -1, 0, 1, crc + 15, -1, 5));
    trials.push_back(image_trial("a body byte", -1, 0, 1, 64 + 37, -1, 5));
    trials.push_back(image_trial("a reserved header word with the old CRC", 12, 32'h1234_5678, 0, -1, -1, 5));
    trials.push_back(image_trial("MODEL_LEN 0", -1, 0, 1, -1, 0, 4));
    trials.push_back(image_trial("MODEL_LEN 16", -1, 0, 1, -1, 16, 4));
    trials.push_back(image_trial("MODEL_LEN one byte short", -1, 0, 1, -1, longint'(size) - 1, 4));
    trials.push_back(image_trial("MODEL_LEN one byte long", -1, 0, 1, -1, longint'(size) + 1, 4));
    trials.push_back(image_trial("MODEL_LEN 2^16 long", -1, 0, 1, -1, longint'(size) + 'h1_0000, 4));
    trials.push_back(image_trial("MODEL_LEN 0xFFFFFFF0", -1, 0, 1, -1, 64'hFFFF_FFF0, 4));
    trials.push_back(image_trial("MODEL_LEN 0xFFFFFFFF", -1, 0, 1, -1, 64'hFFFF_FFFF, 4));

    n = 1;
    rd_value(REG_CNT_LOADS_ERR, errors);
    foreach (trials[i]) begin
      trial_t t = trials[i];
      bytes_t image = good;
      if (t.header_word >= 0) put_word(image, 4 * t.header_word, t.header_value);
      if (t.reseal) seal(image);
      if (t.flip >= 0) image[t.flip] ^= 8'h80;
      wr(REG_IRQ_STATUS, 32'd1 << IRQ_LOAD_ERR | 32'd1 << IRQ_LOAD_DONE);
      mem_put(IMAGE_B, image);
      wr(REG_MODEL_ADDR, IMAGE_B);
      wr(REG_MODEL_LEN, t.length < 0 ? size : 32'(t.length));
      ctrl(CTRL_LOAD);
      wait_load();
      errors++;
      rd_value(REG_LOAD_STATUS, status);
      rd_value(REG_IRQ_STATUS, irq);
      rd_value(REG_STATUS, banks);
      `CHECK((status & 'hF) == t.cause && ((status >> LOAD_BANK_BIT) & 1) == 1,
             ("%s: LOAD_STATUS 0x%03x, cause %0d in bank 1 expected", t.what, status, t.cause));
      rd_value(REG_CNT_LOADS_ERR, value);
      `CHECK(value == errors, ("%s: CNT_LOADS_ERR not %0d", t.what, errors));
      `CHECK((irq & (32'd1 << IRQ_LOAD_ERR)) != 0 && (irq & (32'd1 << IRQ_LOAD_DONE)) == 0,
             ("%s: IRQ_STATUS 0x%04x", t.what, irq));
      ok = bank_state(banks, 0) == 3 && bank_state(banks, 1) == 0;
      rd_match(ok, REG_MODEL_ID1, '1, 0);
      `CHECK(ok, ("%s: STATUS 0x%08x, bank 0 LIVE and bank 1 EMPTY expected", t.what, banks));
      if (n % 6 == 0) begin
        void'(send_frame(c.frames[n % scenes], back_to_back(200)));
        settle();
      end
      n++;
    end

    // images on the limits of every rule: one class, bases at both ends of
    // 24 bits, reserved words and the model ID all ones
    limits = good;
    put_word(limits, 16, 1);
    put_word(limits, 20, 32'hFFFF_FFFF);
    put_word(limits, 24, 32'h007F_FFFF);
    put_word(limits, 28, 32'hFF80_0000);
    put_word(limits, 32, 32'hFFFF_FFFF);
    put_word(limits, 36, 0);
    for (int w = 10; w < 16; w++) put_word(limits, 4 * w, 32'hFFFF_FFFF - w);
    seal(limits);
    load(IMAGE_B, limits);
    ok = 1;
    rd_match(ok, REG_LOAD_STATUS, 'hF, 0);
    rd_match(ok, REG_MODEL_ID1, '1, 32'hFFFF_FFFF);
    check(ok, "image on the limits of every header rule refused");
    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[n % scenes], traffic()));
    n++;
    settle();
    rd(REG_MODEL_ID1);

    four = good;
    put_word(four, 16, 4);
    put_word(four, 20, 0);
    put_word(four, 24, 32'hFFFF_FFFF);
    put_word(four, 28, 1);
    put_word(four, 32, 32'h0040_0000);
    put_word(four, 36, 32'hFFC0_0000);
    seal(four);
    load(IMAGE_A, four);
    ok = 1;
    rd_match(ok, REG_LOAD_STATUS, 'hF, 0);
    if (ok) begin
      rd_value(REG_STATUS, value);
      ok = bank_state(value, 0) == 2;
    end
    check(ok, "four-class image with model ID 0 refused");
    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[n % scenes], traffic()));
    n++;
    settle();

    // a fault armed across a load refused for its length
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, ecc_fault(7, -1));
    load(IMAGE_B, good, size + 16);
    rd_value(REG_LOAD_STATUS, value);
    check((value & 'hF) == 4, "load 16 bytes long not refused for its length");
    rd_value(REG_ECC_INJ, value);
    check((value & (32'd1 << ECC_INJ_ARM)) != 0, "ECC_INJ.ARM cleared by a load refused for its length");
    rd_value(REG_CNT_ECC_CORR, corrected);
    load(IMAGE_B, good);
    rd_value(REG_ECC_INJ, value);
    check((value & (32'd1 << ECC_INJ_ARM)) == 0, "ECC_INJ.ARM still set after a good load");
    ctrl(CTRL_SWAP);
    tag = send_frame(c.frames[n % scenes], traffic());
    n++;
    settle();
    drain(200000);
    tiles = c.value("tiles_x") * c.value("tiles_y");
    // The raw read for the message goes ahead of the compared read, the order
    // in which the C++ bench issued them (gcc evaluates arguments right to left).
    rd_raw(REG_CNT_ECC_CORR, raw);
    ok = frame_number(tag) != 0;
    rd_match(ok, REG_CNT_ECC_CORR, '1, corrected + tiles);
    `CHECK(ok, ("single-bit fault in the root of tree 0: CNT_ECC_CORR %0d, %0d expected", raw, corrected + tiles));
    closing_checks();
  endtask

  // ECC ERRORS
  // One injected frame. bad holds the tiles that must read an uncorrectable word.
  task ecc_inject(string what, bit bad[int], hbd_errors_ecc_seen seen);
    int unsigned value;
    bit frame_bad;

    rd_value(REG_FRAME_NUM, value);
    seen.from = value + 1;
    seen.tile_flags.delete();
    seen.frames = 0;
    ctrl(CTRL_INJECT);
    wait_inject();
    drain(200000);
    `CHECK(seen.frames == 1 && seen.tile_flags.num() == ECC_TILES,
           ("%s: %0d frame and %0d tile records", what, seen.frames, seen.tile_flags.num()));
    foreach (seen.tile_flags[t]) begin
      bit want = bad.exists(t);
      int unsigned flags = seen.tile_flags[t];
      `CHECK(((flags & 'h42) == 'h42) == want && ((flags & 'h42) == 0) == !want,
             ("%s: tile %0d flags 0x%02x, %s expected", what, t, flags,
              want ? string'("invalid and uncorrectable") : string'("valid")));
    end
    frame_bad = bad.num() != 0;
    `CHECK(((seen.frame_flags & 'h42) == 'h42) == frame_bad, ("%s: frame flags 0x%02x", what, seen.frame_flags));
  endtask

  // Faults planted through ECC_INJ in both banks with the scrubber off, so
  // every count is exact. The injected vectors choose the leaf each tile
  // reaches, so the tiles that read a faulty leaf are known from the model's
  // tree walk. A double-bit fault in a leaf of bank 1 marks exactly those
  // tiles invalid, a single-bit fault is corrected once per tile, a
  // double-bit fault in check bits alone is uncorrectable, and a swap on the
  // tuser beat after a frame under a corrupt bank makes only the later frame
  // valid. The corrupt bit survives a failed load into its bank and clears
  // at a good one. A fault named past the last body word is never written.
  task errors_ecc();
    hbd_case c = load_case(case_name("main256"));
    hbd_ensemble e0 = c.ens[0];
    hbd_ensemble e1 = c.ens[1];
    int scenes = scene_frames(c);
    bytes_t vectors, broken;
    int feat[ECC_TILES][32];
    hbd_errors_ecc_seen seen = new();
    hbd_errors_pixel_flags pixel_flags = new();
    bit readers[int];
    bit none[int];
    bit every[int];
    int tree, leaf, bad_frame, good_frame;
    int unsigned uncorrectable, corrected, status, value, under, after;
    longint unsigned triggers_before;

    bring_up();
    start_case(c, e0, ALWAYS_HIT);
    wr(REG_SCRUB_INT, 0);
    void'(send_frame(c.frames[0 % scenes], traffic()));
    settle();

    vectors = new[128 * ECC_TILES];
    foreach (vectors[i]) vectors[i] = c.inject[i];
    mem_put(INJECT, vectors);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, ECC_TILES);
    for (int t = 0; t < ECC_TILES; t++)
      for (int i = 0; i < 32; i++) begin
        int unsigned w = 0;
        for (int b = 0; b < 4; b++) w |= 32'(vectors[128 * t + 4 * i + b]) << (8 * b);
        feat[t][i] = int'((w & 'hFF_FFFF) ^ 'h80_0000) - 'h80_0000;
      end
    on_record(seen);

    // double-bit fault in bank 1, in the leaf tile 0 reaches in the first
    // tree where some other tile reaches another leaf
    for (tree = 0; tree < build.trees; tree++) begin
      leaf = hbd_ref_ens_leaf(e1.ens, tree, feat[0]);
      readers.delete();
      for (int t = 0; t < ECC_TILES; t++)
        if (hbd_ref_ens_leaf(e1.ens, tree, feat[t]) == leaf) readers[t] = 1;
      if (readers.num() < ECC_TILES) break;
    end
    check(tree < build.trees, "no tree sends the injected tiles to different leaves");
    info($sformatf("leaf %0d of tree %0d is reached by %0d of %0d injected tiles", leaf, tree, readers.num(),
                   ECC_TILES));
    rd_value(REG_CNT_ECC_UNCORR, uncorrectable);
    wr(REG_ECC_INJ_WORD, 32'(hbd_ref_word_index(build.trees, build.depth, leaf, tree)));
    wr(REG_ECC_INJ, ecc_fault(0, 31));
    load(IMAGE_B, e1.image);
    ctrl(CTRL_SWAP);
    ecc_inject("double-bit fault in a leaf of bank 1", readers, seen);
    rd_value(REG_STATUS, status);
    `CHECK(((status >> STAT_CORRUPT1) & 1) != 0 && ((status >> STAT_CORRUPT0) & 1) == 0,
           ("STATUS 0x%08x, bank 1 alone corrupt", status));
    rd_value(REG_CNT_ECC_UNCORR, value);
    check(value == uncorrectable + readers.num(), "CNT_ECC_UNCORR not raised once per tile that read the faulty leaf");

    // a pixel frame under the corrupt bank, then a swap to a clean bank 0 on
    // the next tuser beat
    load(IMAGE_A, e0.image);
    triggers_before = triggers_expected();
    bad_frame = send_frame(c.frames[1 % scenes], back_to_back(1));
    good_frame = send_frame(c.frames[2 % scenes], back_to_back(300));
    wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, good_frame, 0, 0, 0);
    on_record(pixel_flags);
    settle();
    drain(200000);
    check(triggers_expected() == triggers_before + 1, "only the frame after the swap is expected to trigger");
    under = pixel_flags.of(frame_number(bad_frame));
    after = pixel_flags.of(frame_number(good_frame));
    `CHECK((under & 'h02) != 0 && (after & 'h02) == 0,
           ("frames around the swap: flags 0x%02x under the corrupt bank, 0x%02x after the swap", under, after));
    rd_value(REG_STATUS, status);
    `CHECK(bank_state(status, 0) == 3 && bank_state(status, 1) == 0 && ((status >> STAT_CORRUPT1) & 1) != 0,
           ("STATUS 0x%08x after the swap, bank 1 EMPTY and still corrupt expected", status));

    // a failed load into bank 1 keeps its corrupt bit, a good one clears it
    broken = e1.image;
    broken[broken.size() - 16] ^= 1;
    load(IMAGE_B, broken);
    rd_value(REG_STATUS, value);
    check(((value >> STAT_CORRUPT1) & 1) != 0, "corrupt bit of bank 1 cleared by a failed load");
    // single-bit fault in the root of tree 2 of bank 1, corrected once by every tile
    rd_value(REG_CNT_ECC_CORR, corrected);
    wr(REG_ECC_INJ_WORD, 2);
    wr(REG_ECC_INJ, ecc_fault(38, -1));
    load(IMAGE_B, e1.image);
    rd_value(REG_STATUS, value);
    check(((value >> STAT_CORRUPT1) & 1) == 0, "corrupt bit of bank 1 not cleared by a good load");
    ctrl(CTRL_SWAP);
    ecc_inject("single-bit fault in check bit 38 of bank 1", none, seen);
    rd_value(REG_CNT_ECC_CORR, value);
    check(value == corrected + ECC_TILES, "CNT_ECC_CORR not raised once per injected tile");

    // double-bit fault in two check bits of the root of tree 0 in bank 0
    wr(REG_ECC_INJ_WORD, 0);
    wr(REG_ECC_INJ, ecc_fault(32, 36));
    load(IMAGE_A, e0.image);
    ctrl(CTRL_SWAP);
    for (int t = 0; t < ECC_TILES; t++) every[t] = 1;
    ecc_inject("double-bit fault in check bits of bank 0", every, seen);
    triggers_before = triggers_expected();
    void'(send_frame(c.frames[3 % scenes], traffic()));
    settle();
    check(triggers_expected() == triggers_before, "a frame under a bank with an uncorrectable root expected to trigger");
    rd_value(REG_STATUS, value);
    check(((value >> STAT_CORRUPT0) & 1) != 0, "bank 0 not corrupt after an uncorrectable root");

    // single-bit fault in data bit 0 of the last body word, and a fault named
    // past the body, which no load writes
    rd_value(REG_CNT_ECC_CORR, corrected);
    wr(REG_ECC_INJ_WORD, body_words() - 1);
    wr(REG_ECC_INJ, ecc_fault(0, 0));
    load(IMAGE_B, e1.image);
    rd_value(REG_ECC_INJ, value);
    check((value & (32'd1 << ECC_INJ_ARM)) == 0, "fault in the last body word not written");
    ctrl(CTRL_SWAP);
    void'(send_frame(c.frames[4 % scenes], traffic()));
    settle();
    wr(REG_ECC_INJ_WORD, body_words());
    wr(REG_ECC_INJ, ecc_fault(3, 20));
    load(IMAGE_A, e0.image);
    rd_value(REG_ECC_INJ, value);
    check((value & (32'd1 << ECC_INJ_ARM)) != 0, "fault past the last body word cleared ARM");
    rd_value(REG_STATUS, value);
    check(((value >> STAT_CORRUPT0) & 1) == 0, "corrupt bit of bank 0 not cleared by a good load");
    ctrl(CTRL_SWAP);
    ecc_inject("fault named past the body", none, seen);
    void'(send_frame(c.frames[5 % scenes], traffic()));
    settle();
    rd(REG_CNT_ECC_CORR);
    rd(REG_CNT_ECC_UNCORR);
    wr(REG_ECC_INJ, 0);
    closing_checks();
  endtask

  // RESET IN MID-OPERATION
  task at_reset(string what);
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS, REG_FRAME_NUM,
                             REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_WR, REG_REC_INFLIGHT, REG_ECC_INJ,
                             REG_SCRUB_INT};
    int unsigned value;
    foreach (regs[i]) begin
      rd_value(regs[i], value);
      `CHECK(value == 0, ("%s: register 0x%03x not 0 after the reset", what, regs[i]));
    end
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) begin
      rd_value(a, value);
      `CHECK(value == 0, ("%s: counter 0x%03x not 0 after the reset", what, a));
    end
  endtask

  task restart(hbd_case c, int j);
    bring_up();
    start_case(c, c.ens[0], ALWAYS_HIT);
    void'(send_frame(c.frames[j % scene_frames(c)], traffic()));
    settle();
  endtask

  // rst_n is asserted while each kind of error is under way: a load whose
  // last burst holds a DECERR, an injection whose third frame holds an
  // SLVERR, a failing record write whose response is held, a frame open in a
  // long tvalid gap after a long line, and a double-bit fault in a READY bank
  // waiting for the scrubber. After each release every register must be back
  // at reset, and the block is brought up again and scores frames against
  // the reset model.
  task errors_reset();
    hbd_case c = load_case(case_name("main256"));
    int scenes = scene_frames(c);
    bytes_t image = c.ens[1].image;
    int unsigned last, bad, value;
    stream_opts_t o;
    beats_t open;
    bit set;

    // load with a DECERR in its last burst
    restart(c, 0);
    last = IMAGE_B + image.size() - 16;
    mem_error_resp(last, 16, DECERR);
    mem_put(IMAGE_B, image);
    wr(REG_MODEL_ADDR, IMAGE_B);
    wr(REG_MODEL_LEN, image.size());
    ctrl(CTRL_LOAD);
    wait_cycles(image.size() / 32);
    busy(STAT_LOAD_BUSY, set);
    check(set, "load finished before the reset");
    reset(6);
    mem_error_resp(last, 16, OKAY);
    at_reset("reset during a load");

    // injection with an SLVERR in its third frame
    restart(c, 1);
    mem_put(INJECT, c.inject);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 3);
    wr(REG_INJ_TILES, 16);
    bad = INJECT + 128 * 16 * 2 + 128 * 5 + 16 * 3;
    mem_error(bad, 16, 1);
    ctrl(CTRL_INJECT);
    wait_cycles(150);
    busy(STAT_INJ_ACTIVE, set);
    check(set, "injection finished before the reset");
    reset(4);
    mem_error(bad, 16, 0);
    at_reset("reset during an injection");

    // failing record write with its response held
    restart(c, 2);
    fail_write_resp(writes_seen() + 2, SLVERR);
    write_hold(HOLD_B);
    void'(send_frame(c.frames[3 % scenes], back_to_back(100)));
    settle();
    rd_raw(REG_REC_INFLIGHT, value);
    check(value != 0, "no record held before the reset");
    reset(5);
    write_hold(0);
    fail_write_clear();
    at_reset("reset with a write response held");

    // a long line, then a frame left open in a long tvalid gap
    restart(c, 4);
    o = back_to_back(0);
    o.long_line = 10;
    o.long_extra = 2;
    o.lines = 12;
    void'(send_frame(c.frames[5 % scenes], o));
    open = first_beats(frame_beats(c.frames[6 % scenes], 21), c.width / 4 * 20 + c.width / 8);
    void'(send_beats(open, back_to_back(0)));
    wait_stream();
    wait_cycles(1000);
    rd_value(REG_STATUS, value);
    check((value & (32'd1 << STAT_IN_FRAME)) != 0, "frame not open before the reset");
    reset(7);
    at_reset("reset in a tvalid gap");

    // double-bit fault in a READY bank that the scrubber has not reached yet
    restart(c, 6);
    wr(REG_ECC_INJ_WORD, body_words() - 1);
    wr(REG_ECC_INJ, ecc_fault(4, 9));
    load(IMAGE_B, image);
    wr(REG_SCRUB_INT, 64);
    wait_cycles(500);
    reset(3);
    at_reset("reset before a scrubber find");

    restart(c, 7);
    void'(send_frame(c.frames[0 % scenes], traffic()));
    closing_checks();
  endtask

  // DISPATCH
  function longint unsigned budget(string name);
    case (name)
      "errors_load_read": return 8000000;
      "errors_inject_read": return 8000000;
      "errors_write": return 6000000;
      "errors_stream": return 4000000;
      "errors_registers": return 2000000;
      "errors_image": return 8000000;
      "errors_ecc": return 4000000;
      "errors_reset": return 4000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "errors_load_read": errors_load_read();
      "errors_inject_read": errors_inject_read();
      "errors_write": errors_write();
      "errors_stream": errors_stream();
      "errors_registers": errors_registers();
      "errors_image": errors_image();
      "errors_ecc": errors_ecc();
      "errors_reset": errors_reset();
      default: ;
    endcase
  endtask

endclass

// RECORD HOOKS

// Tile and frame records of injected frames from first_frame on
class hbd_errors_inject_seen extends hbd_record_hook;
  int unsigned first_frame;
  bit tiles[longint unsigned];  // frame number in bits 63:32, tile below
  int unsigned tile_count[int unsigned];
  bit frames[int unsigned];

  function void clear();
    tiles.delete();
    tile_count.delete();
    frames.delete();
  endfunction

  function int unsigned tiles_of(int unsigned number);
    return tile_count.exists(number) ? tile_count[number] : 0;
  endfunction

  virtual function void seen(record_t r);
    longint unsigned key;
    if (!r.okay || (hbd_tests_errors::rec_flags(r) & 1) == 0 || r.w[1] < first_frame) return;
    if (hbd_tests_errors::rec_type(r) == 1) begin
      key = {r.w[1], 32'(hbd_tests_errors::rec_tile(r))};
      if (!tiles.exists(key)) begin
        tiles[key] = 1;
        tile_count[r.w[1]] = tiles_of(r.w[1]) + 1;
      end
    end
    if (hbd_tests_errors::rec_type(r) == 2) frames[r.w[1]] = 1;
  endfunction
endclass

// Every record lands in the slot that follows the last OKAY
class hbd_errors_slot_expect extends hbd_record_hook;
  int unsigned slots;
  int unsigned okay;  // records written with OKAY since the ring was set up
  int unsigned failed;

  virtual function void seen(record_t r);
    int unsigned want = okay % slots;
    `CHECK(r.slot == want, ("record of frame %0d written to slot %0d, slot %0d expected", r.w[1], r.slot, want));
    if (r.okay) okay++;
    else failed++;
  endfunction
endclass

// Flags of injected tile and frame records from frame number from on
class hbd_errors_ecc_seen extends hbd_record_hook;
  int unsigned from;
  int unsigned tile_flags[int];
  int frames;
  int unsigned frame_flags;

  virtual function void seen(record_t r);
    if (!r.okay || (hbd_tests_errors::rec_flags(r) & 1) == 0 || r.w[1] < from) return;
    if (hbd_tests_errors::rec_type(r) == 1) tile_flags[hbd_tests_errors::rec_tile(r)] = hbd_tests_errors::rec_flags(r);
    if (hbd_tests_errors::rec_type(r) == 2) begin
      frames++;
      frame_flags = hbd_tests_errors::rec_flags(r);
    end
  endfunction
endclass

// Flags of pixel frame records by frame number
class hbd_errors_pixel_flags extends hbd_record_hook;
  int unsigned flags[int unsigned];

  function int unsigned of(int unsigned number);
    return flags.exists(number) ? flags[number] : 0;
  endfunction

  virtual function void seen(record_t r);
    if (r.okay && hbd_tests_errors::rec_type(r) == 2 && (hbd_tests_errors::rec_flags(r) & 1) == 0)
      flags[r.w[1]] = hbd_tests_errors::rec_flags(r);
  endfunction
endclass
