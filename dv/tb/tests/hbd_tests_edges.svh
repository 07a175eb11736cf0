class hbd_tests_edges extends hbd_tests_base;

  // PROBE WINDOW
  // A clear is placed from two edges before the causing beat up to two edges
  // after its count edge, which comes two edges after the beat.
  localparam int COUNT_EDGE = 2;
  localparam int FIRST_EDGE = -2;
  localparam int LAST_EDGE = 4;

  function int unsigned kept(int edges, int count_edge);
    return edges <= count_edge ? 1 : 0;
  endfunction

  function longint unsigned budget(string name);
    case (name)
      "edge_swap": return 2000000;
      "edge_swap_again": return 2000000;
      "edge_ring_config": return 2000000;
      "edge_status_commands": return 2000000;
      "edge_trigger": return 2000000;
      "edge_counters": return 2000000;
      "edge_irq_beats": return 2000000;
      "reset_edges": return 2000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "edge_swap": edge_swap();
      "edge_swap_again": edge_swap_again();
      "edge_ring_config": edge_ring_config();
      "edge_status_commands": edge_status_commands();
      "edge_trigger": edge_trigger();
      "edge_counters": edge_counters();
      "edge_irq_beats": edge_irq_beats();
      "reset_edges": reset_edges();
      default: ;
    endcase
  endtask

  function new();
    timestamp_load = 64'h0000_0002_0002_0000;
  endfunction

  // SOFTWARE STEPS
  // Writes the case's set with k = n = 1. A non-zero thr replaces every
  // class threshold.
  task write_set(hbd_case c, hbd_ensemble e, int unsigned thr, int unsigned record_mode);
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
    for (int unsigned i = 0; i < 4; i++)
      wr(REG_CLASS_THR0 + 4 * i, thr != 0 ? thr : e.thr[i]);
    wr(REG_PERSIST, (32'd1 << PERSIST_K_LSB) | (32'd1 << PERSIST_N_LSB));
    wr(REG_RECORD_MODE, record_mode);
    wr(REG_TRIG_WIDTH, 4);
  endtask

  task start_case(hbd_case c, hbd_ensemble e, int unsigned thr = 0, int unsigned record_mode = 2);
    load(IMAGE_A, e.image);
    write_set(c, e, thr, record_mode);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
    void'(send_frame(c.frames[0], stream_opts()));
  endtask

  // STIMULUS
  function stream_opts_t idle_after(int cycles);
    stream_opts_t o = stream_opts();
    o.after = cycles;
    return o;
  endfunction

  function beat_t plain_beat();
    beat_t b;
    b.data = 0;
    b.user = 0;
    b.last = 0;
    return b;
  endfunction

  // Sets tuser and tlast on one beat, so a frame starts and a short line
  // discards it at once.
  function beat_t pulse();
    beat_t b = plain_beat();
    b.user = 1;
    b.last = 1;
    return b;
  endfunction

  function beats_t single(beat_t b);
    beats_t beats;
    beats.push_back(b);
    return beats;
  endfunction

  function beats_t pulse_then_beat();
    beats_t beats;
    beats.push_back(pulse());
    beats.push_back(plain_beat());
    return beats;
  endfunction

  task after_stream();
    wait_stream();
    wait_cycles(8);
  endtask

  task irq_bit(int bit_index, output int unsigned value);
    int unsigned status;
    rd_value(REG_IRQ_STATUS, status);
    value = (status >> bit_index) & 1;
  endtask

  task closing_checks();
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                             REG_FRAME_NUM, REG_RING_WR, REG_RING_RD, REG_REC_INFLIGHT,
                             REG_MODEL_ID0, REG_MODEL_ID1};
    closing_sequence(regs, 0);
  endtask

  task load_other(hbd_case c, inout int probe);
    probe++;
    load(probe % 2 != 0 ? IMAGE_B : IMAGE_A, c.ens[probe % 2].image);
  endtask

  // SWAP AGAINST A W1C
  // IRQ_SWAP of a frame start is counted two edges after its tuser beat.
  // Every probe loads the bank that is not LIVE, requests a swap and sends a
  // short-line frame that takes it, and a W1C of SWAP lands at one edge of
  // the window. Two probes then write CTRL.SWAP on the tuser edge itself with
  // the W1C two and three edges later. The last two write another CTRL.SWAP
  // one and two edges after the beat that takes the first, and that request
  // must stay pending for the next frame.
  task edge_swap();
    hbd_case c = load_case(case_name("main256"));
    int unsigned swap = 32'd1 << IRQ_SWAP;
    int probe = 0;
    int tag;
    int unsigned bit_value;
    int unsigned status;
    bring_up();
    start_case(c, c.ens[0]);
    settle();

    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      load_other(c, probe);
      wr(REG_IRQ_STATUS, swap);
      ctrl(CTRL_SWAP);
      tag = send_beats(single(pulse()), idle_after(50));
      wr_at(REG_IRQ_STATUS, swap, tag, 0, 0, edges);
      after_stream();
      irq_bit(IRQ_SWAP, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.SWAP %0d after a W1C %0d edges after the tuser beat that took the swap",
              bit_value, edges))
      rd_value(REG_STATUS, status);
      `CHECK((status & (32'd1 << STAT_SWAP_PEND)) == 0,
             ("STATUS 0x%08x: swap still pending after a frame start", status))
      rd(REG_MODEL_ID0);
      rd(REG_MODEL_ID1);
    end

    // CTRL.SWAP on the tuser edge
    for (int edges = COUNT_EDGE; edges <= COUNT_EDGE + 1; edges++) begin
      load_other(c, probe);
      wr(REG_IRQ_STATUS, swap);
      tag = send_beats(pulse_then_beat(), idle_after(50));
      wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, tag, 0, 0, 0);
      wr_at(REG_IRQ_STATUS, swap, tag, 0, 1, edges - 1);
      after_stream();
      irq_bit(IRQ_SWAP, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.SWAP %0d after a W1C %0d edges after a tuser beat that met its CTRL.SWAP",
              bit_value, edges))
      rd(REG_STATUS);
    end

    // Second CTRL.SWAP after the taking beat
    for (int edges = 1; edges <= 2; edges++) begin
      load_other(c, probe);
      ctrl(CTRL_SWAP);
      tag = send_beats(single(pulse()), idle_after(50));
      wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_STATUS, status);
      `CHECK((status & (32'd1 << STAT_SWAP_PEND)) != 0,
             ("STATUS 0x%08x: a CTRL.SWAP %0d edges after the tuser beat that took the pending swap was lost",
              status, edges))
      load_other(c, probe);
      void'(send_beats(single(pulse()), idle_after(50)));
      after_stream();
      rd_value(REG_STATUS, status);
      `CHECK((status & (32'd1 << STAT_SWAP_PEND)) == 0,
             ("STATUS 0x%08x: the second swap was not taken", status))
    end

    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // TRIGGER AGAINST A W1C
  // IRQ_TRIGGER is counted together with CNT_TRIGGERS at edge e0 + L + 1.
  // Every frame hits, and a W1C of TRIGGER lands from two edges before that
  // edge to two edges after it.
  task edge_trigger();
    hbd_case c = load_case(case_name("main256"));
    int unsigned trigger = 32'd1 << IRQ_TRIGGER;
    int count_edge = int'(build.latency) + 1;
    hbd_frame frame;
    longint unsigned triggers_before;
    int tag;
    int unsigned bit_value;
    bring_up();
    start_case(c, c.ens[0], ALWAYS_HIT, 0);
    settle();

    for (int edges = count_edge - 2; edges <= count_edge + 2; edges++) begin
      frame = c.frames[(edges - count_edge + 3) % c.frames.size()];
      wr(REG_IRQ_STATUS, trigger);
      triggers_before = triggers_expected();
      tag = send_frame(frame, idle_after(50));
      wr_at(REG_IRQ_STATUS, trigger, tag, frame.h - 1, frame.w / 4 - 1, edges);
      settle();
      `CHECK(triggers_expected() == triggers_before + 1, ("frame %0d not expected to trigger", frame_number(tag)))
      irq_bit(IRQ_TRIGGER, bit_value);
      `CHECK(bit_value == kept(edges, count_edge),
             ("IRQ_STATUS.TRIGGER %0d after a W1C at edge e0 + L + %0d", bit_value,
              edges - int'(build.latency)))
    end

    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // STRAY BEATS AND INJECTION DROPS AGAINST A CLEAR
  // CNT_STRAY and CNT_INJ_DROP are counted two edges after the beat. One
  // stray beat meets a CTRL.CNT_CLR at each edge of the window. The read
  // master's address channel is then held, so an injection stays active
  // without reading a vector while short-line frames are dropped, and each
  // drop meets a clear in the same way.
  task edge_counters();
    hbd_case c = load_case(case_name("main256"));
    int unsigned clear = 32'd1 << CTRL_CNT_CLR;
    bus_cfg_t held;
    int tag;
    int unsigned strays;
    int unsigned drops;
    int unsigned status;
    bring_up();
    start_case(c, c.ens[0]);
    settle();
    drain(200000);

    // Stray beat
    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      tag = send_beats(single(plain_beat()), idle_after(50));
      wr_at(REG_CTRL, clear, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_CNT_STRAY, strays);
      `CHECK(strays == kept(edges, COUNT_EDGE),
             ("CNT_STRAY %0d after a clear %0d edges after a stray beat, %0d expected", strays, edges,
              kept(edges, COUNT_EDGE)))
    end

    // Frames dropped for an injection
    mem_put(INJECT, c.inject);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 4);
    held = bus_config();
    held.ar = 0.0;
    bus(held);
    ctrl(CTRL_INJECT);
    wait_cycles(64);
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_INJ_ACTIVE)) != 0, ("injection not active after its request"))

    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      tag = send_beats(single(pulse()), idle_after(50));
      wr_at(REG_CTRL, clear, tag, 0, 0, edges);
      after_stream();
      rd_value(REG_CNT_INJ_DROP, drops);
      `CHECK(drops == kept(edges, COUNT_EDGE),
             ("CNT_INJ_DROP %0d after a clear %0d edges after the dropped tuser beat, %0d expected", drops,
              edges, kept(edges, COUNT_EDGE)))
      rd(REG_CNT_SHORT);
      rd(REG_CNT_STRAY);
    end

    // The model decides an injected frame when the injection starts and the
    // block decides it once the vectors arrive, so the clears above met the
    // two at different times. One more clear after the injection brings every
    // counter back in line with the model.
    bus(bus_config());
    wait_inject(400000);
    drain(200000);
    ctrl(CTRL_CNT_CLR);
    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

  // DISCARDS AND REFUSED APPLIES AGAINST A W1C
  // IRQ_DISCARD of a long line or a missing line, and IRQ_APPLY_ERR of a
  // refused apply, are set two edges after the beat. A W1C of the bit lands
  // at every edge of the window. Two more probes delay the refused apply with
  // a shadow write on the tuser edge.
  task edge_irq_beats();
    hbd_case c = load_case(case_name("main256"));
    int unsigned discard = 32'd1 << IRQ_DISCARD;
    int unsigned apply_err = 32'd1 << IRQ_APPLY_ERR;
    hbd_frame f = c.frames[1];
    stream_opts_t o;
    int tag;
    int unsigned bit_value;
    bring_up();
    start_case(c, c.ens[0]);
    settle();

    // Long line on beat W/4 - 1 of line 0
    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      wr(REG_IRQ_STATUS, discard);
      o = idle_after(50);
      o.lines = 1;
      o.long_line = 0;
      tag = send_frame(f, o);
      wr_at(REG_IRQ_STATUS, discard, tag, 0, f.w / 4 - 1, edges);
      after_stream();
      irq_bit(IRQ_DISCARD, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.DISCARD %0d after a W1C %0d edges after a long-line discard", bit_value, edges))
    end
    rd(REG_CNT_LONG);

    // Missing line from a tuser beat after two lines
    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      wr(REG_IRQ_STATUS, discard);
      o = idle_after(0);
      o.lines = 2;
      void'(send_frame(f, o));
      tag = send_beats(single(pulse()), idle_after(50));
      wr_at(REG_IRQ_STATUS, discard, tag, 0, 0, edges);
      after_stream();
      irq_bit(IRQ_DISCARD, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.DISCARD %0d after a W1C %0d edges after a missing-line discard", bit_value, edges))
    end
    rd(REG_CNT_MISSING);

    // Refused apply with TILES_X above 8
    wr(REG_TILES_X, 9);
    for (int edges = FIRST_EDGE; edges <= LAST_EDGE; edges++) begin
      wr(REG_IRQ_STATUS, apply_err);
      ctrl(CTRL_APPLY);
      tag = send_beats(single(pulse()), idle_after(50));
      wr_at(REG_IRQ_STATUS, apply_err, tag, 0, 0, edges);
      after_stream();
      irq_bit(IRQ_APPLY_ERR, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.APPLY_ERR %0d after a W1C %0d edges after the tuser beat", bit_value, edges))
    end

    // Apply delayed by a shadow write
    for (int edges = COUNT_EDGE; edges <= COUNT_EDGE + 1; edges++) begin
      wr(REG_IRQ_STATUS, apply_err);
      ctrl(CTRL_APPLY);
      tag = send_beats(pulse_then_beat(), idle_after(50));
      wr_at(REG_TILES_X, 9, tag, 0, 0, 0);
      wr_at(REG_IRQ_STATUS, apply_err, tag, 0, 1, edges - 1);
      after_stream();
      irq_bit(IRQ_APPLY_ERR, bit_value);
      `CHECK(bit_value == kept(edges, COUNT_EDGE),
             ("IRQ_STATUS.APPLY_ERR %0d after a W1C %0d edges after a tuser beat that met a shadow write",
              bit_value, edges))
    end
    rd(REG_CNT_APPLY_REF);
    wr(REG_TILES_X, int'(c.value("tiles_x")));
    ctrl(CTRL_APPLY);

    void'(send_frame(c.frames[2], traffic()));
    closing_checks();
  endtask

  // EDGES AFTER RESET RELEASE
  // From release edge r the stream carries a tuser beat at r, a tuser beat
  // with tlast at r + 1 and a whole frame of the reset set from r + 2. Only
  // the frame counts, as one accepted frame with no stray beat, and the first
  // APB read completes at r + 3. A second release takes an APB write at
  // r + 3. A third sends eight beats from r with the only tuser at r + 2 and
  // tlast on the last, which make one short line and no stray beat. Two
  // resets of one edge repeat the beats from r and the access at r + 3.
  task reset_edges();
    hbd_case c = load_case(case_name("main256"));
    hbd_frame f = c.frames[0];
    beats_t beats;
    beats_t none;
    beats_t start;
    beats_t one;
    beat_t beat;
    longint unsigned r;
    int unsigned accepted;
    int unsigned stray;
    int unsigned number;
    int unsigned shorts;
    int unsigned value;
    int unsigned enable = 32'h5A5A;
    `CHECK(f.w == RST_FRAME_W && f.h == RST_FRAME_H,
           ("case frame %0dx%0d is not the reset set's size", f.w, f.h))

    // Frame from r + 2
    beat = plain_beat();
    beat.user = 1;
    beat.data = 64'h0FFF_0FFF_0FFF_0FFF;
    beats.push_back(beat);
    beat = plain_beat();
    beat.user = 1;
    beat.last = 1;
    beats.push_back(beat);
    for (int y = 0; y < f.h; y++)
      for (int b = 0; b < f.w / 4; b++) begin
        beat = plain_beat();
        for (int k = 0; k < 4; k++)
          beat.data |= longint'(f.pix[y * f.w + 4 * b + k]) << (16 * k);
        beat.user = y == 0 && b == 0;
        beat.last = b == f.w / 4 - 1;
        beats.push_back(beat);
      end
    reset_with(6, beats, 1);
    r = release_edge();
    rd(REG_ID);
    `CHECK(last_access_edge() == r + 3,
           ("first read completed at edge r + %0d, r + 3 wanted", longint'(last_access_edge() - r)))
    settle();
    rd_value(REG_CNT_ACCEPTED, accepted);
    rd_value(REG_CNT_STRAY, stray);
    rd_value(REG_FRAME_NUM, number);
    `CHECK(accepted == 1 && stray == 0 && number == 1,
           ("frame from edge r + 2: CNT_ACCEPTED %0d, CNT_STRAY %0d and FRAME_NUM %0d, 1, 0 and 1 expected",
            accepted, stray, number))
    rd(REG_CNT_SHORT);
    rd(REG_CNT_DECIDED);
    rd(REG_STATUS);

    // APB write at r + 3
    reset_with(6, none, 1);
    r = release_edge();
    wr(REG_IRQ_ENABLE, enable);
    `CHECK(last_access_edge() == r + 3,
           ("first write completed at edge r + %0d, r + 3 wanted", longint'(last_access_edge() - r)))
    rd_value(REG_IRQ_ENABLE, value);
    `CHECK(value == enable, ("IRQ_ENABLE 0x%08x after a write at edge r + 3, 0x%08x expected", value, enable))

    // Tuser at r + 2 in a short line
    for (int i = 0; i < 8; i++) start.push_back(plain_beat());
    start[2].user = 1;
    start[7].last = 1;
    reset_with(6, start, 0);
    after_stream();
    rd_value(REG_CNT_SHORT, shorts);
    rd_value(REG_CNT_STRAY, stray);
    rd_value(REG_FRAME_NUM, number);
    `CHECK(shorts == 1 && stray == 0 && number == 1,
           ("tuser at edge r + 2: CNT_SHORT %0d, CNT_STRAY %0d and FRAME_NUM %0d, 1, 0 and 1 expected", shorts,
            stray, number))

    // One-edge reset. Tuser beats at r and r + 1 are ignored, the plain
    // beats at r + 2 to r + 4 are stray, a tuser beat at r + 5 starts a short
    // line, and the first read completes at r + 3.
    one.push_back(plain_beat());
    one[0].user = 1;
    one.push_back(plain_beat());
    one[1].user = 1;
    one[1].last = 1;
    for (int i = 2; i < 10; i++) one.push_back(plain_beat());
    one[5].user = 1;
    one[9].last = 1;
    reset_with(1, one, 1);
    r = release_edge();
    rd(REG_ID);
    `CHECK(last_access_edge() == r + 3,
           ("one-edge reset: first read completed at edge r + %0d, r + 3 wanted",
            longint'(last_access_edge() - r)))
    after_stream();
    `CHECK(last_beat_edge(release_item()) == r + 9,
           ("one-edge reset: last release beat at edge r + %0d, r + 9 wanted",
            longint'(last_beat_edge(release_item()) - r)))
    rd_value(REG_CNT_STRAY, stray);
    rd_value(REG_CNT_SHORT, shorts);
    rd_value(REG_FRAME_NUM, number);
    `CHECK(stray == 3 && shorts == 1 && number == 1,
           ("one-edge reset, beats from edge r: CNT_STRAY %0d, CNT_SHORT %0d and FRAME_NUM %0d, 3, 1 and 1 expected",
            stray, shorts, number))

    // One-edge reset with an APB write at r + 3
    reset_with(1, none, 1);
    r = release_edge();
    wr(REG_IRQ_ENABLE, enable ^ 32'hFF);
    `CHECK(last_access_edge() == r + 3,
           ("one-edge reset: first write completed at edge r + %0d, r + 3 wanted",
            longint'(last_access_edge() - r)))
    rd_value(REG_IRQ_ENABLE, value);
    `CHECK(value == (enable ^ 32'hFF),
           ("IRQ_ENABLE 0x%08x after a write at edge r + 3 of a one-edge reset, 0x%08x expected", value,
            enable ^ 32'hFF))

    // Frames after the releases
    bring_up();
    start_case(c, c.ens[0]);
    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
    rd_value(REG_CNT_ACCEPTED, accepted);
    `CHECK(accepted == 2, ("pixel frames after the releases were not accepted"))
  endtask

  // SWAP REQUEST ONE EDGE AFTER A SWAP IS TAKEN
  // A tuser beat takes a pending swap, and CTRL.SWAP is written again at the
  // next edge. That request comes after the frame start, so it must stay
  // pending until the other bank is loaded and the next frame takes it.
  task edge_swap_again();
    hbd_case c = load_case(case_name("main256"));
    int tag;
    int unsigned status;
    bring_up();
    start_case(c, c.ens[0]);
    settle();

    load(IMAGE_B, c.ens[1].image);
    ctrl(CTRL_SWAP);
    tag = send_beats(single(pulse()), idle_after(50));
    wr_at(REG_CTRL, 32'd1 << CTRL_SWAP, tag, 0, 0, 1);
    after_stream();
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_SWAP_PEND)) != 0,
           ("STATUS 0x%08x: a swap written one edge after the tuser beat that took the last one is lost", status))

    load(IMAGE_A, c.ens[0].image);
    void'(send_frame(c.frames[1], traffic()));
    settle();
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_SWAP_PEND)) == 0, ("STATUS 0x%08x: the second swap was not taken", status))
    `CHECK(((status >> STAT_BANK0_LSB) & 7) == 3,
           ("STATUS 0x%08x: bank 0 is not LIVE after the second swap", status))
    rd(REG_MODEL_ID0);
    rd(REG_MODEL_ID1);
    closing_checks();
  endtask

  // RING CONFIGURATION AGAINST THE NEXT ACCESS
  // A RING_SIZE write clears both pointers at its edge, so RING_WR read in
  // the APB access right behind the write is 0. The records written since the
  // ring was set up leave RING_WR above 0 ahead of the write.
  task edge_ring_config();
    hbd_case c = load_case(case_name("main256"));
    int unsigned write_pointer;
    int unsigned after;
    bring_up();
    start_case(c, c.ens[0], 0, 1);
    for (int i = 0; i < 2; i++) begin
      settle();
      drain(200000);
      ring_reader_stop();
      wait_cycles(1000);
      rd_value(REG_RING_WR, write_pointer);
      `CHECK(write_pointer != 0, ("RING_WR is 0 ahead of the write, so the probe shows nothing"))
      wr_async(i != 0 ? REG_RING_BASE : REG_RING_SIZE, i != 0 ? RING : RING_SLOTS);
      rd_value(REG_RING_WR, after);
      `CHECK(after == 0, ("RING_WR %0d read right after a %s write, expected 0", after,
                          i != 0 ? "RING_BASE" : "RING_SIZE"))
      ring_setup(RING, RING_SLOTS);
      ring_reader(300);
      void'(send_frame(c.frames[(i + 1) % c.frames.size()], traffic()));
    end
    closing_checks();
  endtask

  // STATUS RIGHT BEHIND A COMMAND
  // CTRL.HIST_CLR, CTRL.LOAD and an accepted CTRL.INJECT reach STATUS from
  // the edge after their write edge. A STATUS read in the APB access right
  // behind the write therefore shows the state before the command, and the
  // next read shows HIST_PEND, LOAD_BUSY with the target bank LOADING, and
  // INJ_ACTIVE. Every read is also compared with the model.
  task edge_status_commands();
    hbd_case c = load_case(case_name("main256"));
    int unsigned status;
    bring_up();
    start_case(c, c.ens[0]);
    settle();
    drain(200000);

    // History clear with no frame in progress
    wr_async(REG_CTRL, 32'd1 << CTRL_HIST_CLR);
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_HIST_PEND)) == 0,
           ("STATUS 0x%08x right behind CTRL.HIST_CLR: HIST_PEND already set", status))
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_HIST_PEND)) != 0,
           ("STATUS 0x%08x one access after CTRL.HIST_CLR: HIST_PEND clear", status))
    rd(REG_STATUS);

    // Load into bank 1, not LIVE
    mem_put(IMAGE_B, c.ens[1].image);
    wr(REG_MODEL_ADDR, IMAGE_B);
    wr(REG_MODEL_LEN, c.ens[1].image.size());
    wr_async(REG_CTRL, 32'd1 << CTRL_LOAD);
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_LOAD_BUSY)) == 0,
           ("STATUS 0x%08x right behind CTRL.LOAD: LOAD_BUSY already set", status))
    `CHECK(((status >> STAT_BANK1_LSB) & 7) != 1,
           ("STATUS 0x%08x right behind CTRL.LOAD: bank 1 already LOADING", status))
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_LOAD_BUSY)) != 0,
           ("STATUS 0x%08x one access after CTRL.LOAD: LOAD_BUSY clear", status))
    `CHECK(((status >> STAT_BANK1_LSB) & 7) == 1,
           ("STATUS 0x%08x one access after CTRL.LOAD: bank 1 not LOADING", status))
    wait_load();

    // Injection of one frame
    mem_put(INJECT, c.inject);
    wr(REG_INJ_ADDR, INJECT);
    wr(REG_INJ_FRAMES, 1);
    wr(REG_INJ_TILES, 4);
    wr_async(REG_CTRL, 32'd1 << CTRL_INJECT);
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_INJ_ACTIVE)) == 0,
           ("STATUS 0x%08x right behind CTRL.INJECT: INJ_ACTIVE already set", status))
    rd_value(REG_STATUS, status);
    `CHECK((status & (32'd1 << STAT_INJ_ACTIVE)) != 0,
           ("STATUS 0x%08x one access after CTRL.INJECT: INJ_ACTIVE clear", status))
    wait_inject(400000);

    void'(send_frame(c.frames[1], traffic()));
    closing_checks();
  endtask

endclass
