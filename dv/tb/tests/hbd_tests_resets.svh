class hbd_tests_resets extends hbd_tests_base;

  typedef enum int {
    MASTER_DROP,  // reset with the block, so the access ends as rst_n falls
    MASTER_HOLD,  // not reset, keeps the access until pready is sampled high
    MASTER_RETRY  // drops the access at the fall and starts it again near the release
  } master_t;

  localparam int STRAY_BEATS = 12;
  localparam int TARGETS = 4;

  // ACCESS DRIVEN ON THE PINS
  int access_state;  // 0 idle, 1 setup, 2 access
  bit access_dropped;
  bit reset_over;

  // OUTCOMES
  int never_completed;
  int completed_in_reset;  // before edge r
  int completed_held;  // at edge r or r + 1
  int completed_open;  // at edge r + 2
  int completed_after;  // at edge r + 3 or later
  int open_writes_made;
  int open_writes_unseen;
  int pready_low_in_reset;
  int pready_high_in_reset;
  int irq_high_at_fall;
  int trigger_high_at_fall;
  int falls_seen;
  int inside_from_r;
  int inside_from_next;
  int outside_exact;
  int arvalid_high_at_fall;
  int record_open_at_fall;
  int mid_frame_at_fall;
  int reads_after_release;

  function longint unsigned budget(string name);
    case (name)
      "reset_apb": return 600000;
      "reset_late_release": return 1500000;
      "reset_pulse": return 1500000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "reset_apb": reset_apb();
      "reset_late_release": reset_late_release();
      "reset_pulse": reset_pulse();
      default: ;
    endcase
  endtask

  // SOFTWARE STEPS
  // The case's set with k = n = 1, every class threshold at ALWAYS_HIT when
  // hit is set, and the case's first model loaded and swapped in
  task start_traffic(hbd_case c, bit hit, int unsigned trig_width);
    hbd_ensemble e = c.ens[0];
    load(IMAGE_A, e.image);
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
    for (int unsigned i = 0; i < 4; i++) wr(REG_CLASS_THR0 + 4 * i, hit ? ALWAYS_HIT : e.thr[i]);
    wr(REG_PERSIST, (32'd1 << PERSIST_K_LSB) | (32'd1 << PERSIST_N_LSB));
    wr(REG_RECORD_MODE, 2);
    wr(REG_TRIG_WIDTH, trig_width);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
  endtask

  // Registers away from their reset values, and IRQ_LOAD_ERR with irq_o high
  task dirty_registers();
    wr(REG_IRQ_ENABLE, (32'd1 << IRQ_W) - 1);
    wr(REG_RING_BASE, RING + 256 * rand_range(1, 255));
    wr(REG_RING_SIZE, rand_range(2, 4000));
    wr(REG_FRAME_W, 512);
    wr(REG_CLASS_THR2, 32'(rand_u64()));
    wr(REG_SCRUB_INT, rand_range(1, 100));
    wr(REG_INJ_FRAMES, 3);
    wr(REG_TS_LOAD_LO, 32'(rand_u64()));
    ctrl(CTRL_LOAD);
    wait_load();
    ctrl(CTRL_HIST_CLR);
    wait_cycles(4);
  endtask

  // Every listed register, two unlisted offsets and a write to a read-only
  // one, compared with the model
  task read_every_register();
    bit ok;
    for (int unsigned a = REG_ID; a <= REG_BUILD1; a += 4) rd(a);
    rd(12'h00C);
    for (int unsigned a = REG_CTRL; a <= REG_MODEL_ID1; a += 4) rd(a);
    for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) begin
      rd(a);
      rd(a + REG_LIVE_OFS);
    end
    for (int unsigned a = REG_MODEL_ADDR; a <= REG_ECC_INJ_WORD; a += 4) rd(a);
    for (int unsigned a = REG_RING_BASE; a <= REG_INJ_TILES; a += 4) rd(a);
    rd(12'h0CC);
    for (int unsigned a = REG_TS_LOAD_LO; a <= REG_TS_HI; a += 4) rd(a);
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_TRIG_LATE; a += 4) rd(a);
    wr_ok(REG_ID, 0, 4'hF, ok);
    rd(REG_ID);
  endtask

  function bit model_holds(int unsigned addr, int unsigned value);
    int unsigned expected;
    int unsigned mask;
    hbd_ref_advance(model(), last_access_edge());
    void'(hbd_ref_reg_expect(model(), addr, expected, mask));
    return ((value ^ expected) & mask) == 0;
  endfunction

  // OUTPUTS IN RESET
  // The AXI valids follow the AXI4 rule for a master in reset. Once a load or
  // an injection may have been commanded, arvalid is left out.
  function void check_reset_outputs(string when, bit reads_idle = 1'b1);
    virtual hbd_pins_if pins = pins_port();
    virtual hbd_axis_if axis = axis_port();
    virtual hbd_axi_wr_if axi = axi_wr_port();
    virtual hbd_axi_rd_if read_port = axi_rd_port();
    `CHECK(pins.irq_o === 1'b0, ("irq_o %b %s, 0 expected", pins.irq_o, when))
    `CHECK(pins.trigger_o === 1'b0, ("trigger_o %b %s, 0 expected", pins.trigger_o, when))
    `CHECK(axis.tready === 1'b1, ("s_axis_tready %b %s, 1 expected", axis.tready, when))
    `CHECK(axi.awvalid === 1'b0 && axi.wvalid === 1'b0,
           ("m_axi_awvalid %b and m_axi_wvalid %b %s, 0 expected", axi.awvalid, axi.wvalid, when))
    if (!reads_idle) return;
    if (read_port == null) check_fail($sformatf("no handle on the AXI read port %s", when));
    else `CHECK(read_port.arvalid === 1'b0, ("m_axi_arvalid %b %s, 0 expected", read_port.arvalid, when))
  endfunction

  // Forked at the edge whose cycle rst_n falls in, which must be at least
  // 3 ps after that edge.
  function void watch_fall();
    fork
      begin
        virtual hbd_pins_if pins = pins_port();
        bit irq;
        bit trig;
        #2;
        irq = pins.irq_o;
        trig = pins.trigger_o;
        @(negedge pins.rst_n);
        #1;
        falls_seen++;
        if (irq) irq_high_at_fall++;
        if (trig) trigger_high_at_fall++;
        check_reset_outputs("1 ps after rst_n fell");
      end
    join_none
  endfunction

  // Returns at once. reset_over is set when the env's drivers are free again.
  function void start_reset(int cycles);
    reset_over = 1'b0;
    fork
      begin
        beats_t none;
        reset_with(cycles, none, 1'b0);
        reset_over = 1'b1;
      end
    join_none
  endfunction

  // The env drives the APB 1 ps after each edge, idle while it has no access
  // of its own, so this access is driven at 2 ps and wins for the cycle.
  function void drive_access(bit write, int unsigned addr, int unsigned data, int unsigned strb);
    virtual hbd_apb_if bus = apb_port();
    bit on = access_state != 0;
    bus.psel = on;
    bus.penable = access_state == 2;
    bus.pwrite = on && write;
    bus.paddr = on ? addr[11:0] : 12'd0;
    bus.pwdata = on ? data : 32'd0;
    bus.pstrb = on && write ? strb[3:0] : 4'd0;
  endfunction

  // RESET INSIDE AN APB ACCESS
  // rst_n falls at a random point of the setup or the access phase of a read
  // or a write of CTRL, IRQ_STATUS, RING_BASE or RING_SIZE. The master either
  // is reset with the block, holds the access through the reset, or starts it
  // again so that it completes between edge r and r + 4. A write that
  // completes before edge r + 3 has an open outcome (specification, Reset),
  // so it is accepted either made or not made and counted. One that never
  // completes is never made, and one completing at r + 3 or later is made as
  // usual. Every register and output must then read its reset value, later
  // accesses must behave, and frames after the trials are scored as the
  // model says.
  task apb_trial(int target, bit write, bit in_setup, master_t master, bit busy, hbd_case c);
    int unsigned targets[TARGETS] = '{REG_CTRL, REG_IRQ_STATUS, REG_RING_BASE, REG_RING_SIZE};
    int unsigned addr = targets[target];
    virtual hbd_apb_if bus = apb_port();
    virtual hbd_pins_if pins = pins_port();
    int fall = rand_range(1, int'(clock_period()) - 3);
    int cycles = rand_range(1, 6);
    int retry = rand_range(0, 4);
    int unsigned data;
    int unsigned strb = rand_range(0, 1) != 0 ? 4'hF : rand_range(1, 15);
    int unsigned visible[$];
    longint unsigned e0, k, r, restart, n;
    longint unsigned done_edge = 0;
    bit done = 1'b0;
    bit restarted = 1'b0;
    int unsigned value;

    case (target)
      0: begin
        data = rand_range(1, 127);
        visible = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS, REG_CNT_LOADS_ERR};
      end
      1: begin
        data = rand_range(0, 1) != 0 ? 32'hFFFF_FFFF : 32'(rand_u64());
        visible = '{REG_IRQ_STATUS};
      end
      2: begin
        data = 32'(rand_u64());
        visible = '{REG_RING_BASE};
      end
      default: begin
        data = rand_range(1, 65535);
        visible = '{REG_RING_SIZE, REG_RING_WR};
      end
    endcase

    if (busy) begin
      int tag;
      bring_up();
      start_traffic(c, 1'b0, 4);
      tag = send_frame(c.frames[rand_range(0, c.frames.size() - 1)], traffic());
      wait_started(tag);
      wait_cycles(rand_range(100, 12000));
      ring_reader_stop();
      wait_cycles(20);
    end else begin
      dirty_registers();
    end

    // Setup in the cycle after edge e0, access in the next. rst_n falls in
    // the cycle after edge k.
    reset_offsets(fall, 0);
    wait_cycles(1);
    e0 = now();
    k = in_setup ? e0 : e0 + 1;
    r = k + u64_t'(cycles) + 1;
    restart = r + u64_t'(retry) >= k + 3 ? r + u64_t'(retry) - 2 : k + 1;
    access_state = 1;
    access_dropped = 1'b0;
    reset_over = 1'b0;
    if (in_setup) begin
      watch_fall();
      start_reset(cycles);
    end
    fork
      begin
        @(negedge pins.rst_n);
        if (master != MASTER_HOLD && access_state != 0) begin
          access_state = 0;
          access_dropped = 1'b1;
          drive_access(write, addr, data, strb);
        end
      end
    join_none
    #2 drive_access(write, addr, data, strb);

    forever begin
      @(edge_event);
      n = now();
      if (n == k && !in_setup) begin
        watch_fall();
        start_reset(cycles);
      end
      if (access_state == 2) begin
        bit ready = bus.cb.pready;
        if (n >= r)
          `CHECK(ready, ("pready low in the access phase at edge r + %0d", n - r))
        else if (ready) pready_high_in_reset++;
        else pready_low_in_reset++;
        if (ready) begin
          done = 1'b1;
          done_edge = n;
          access_state = 0;
          if (n >= r + 3) begin
            // A completed access is taken as usual from edge r + 3 on.
            if (write) begin
              int expected = hbd_ref_apb_write(model(), n, addr, data, strb);
              `CHECK(bus.cb.pslverr == (expected != 0),
                     ("write of 0x%03x at edge r + %0d: PSLVERR %0d, %0d expected", addr, n - r,
                      bus.cb.pslverr, expected))
            end else begin
              int unsigned expected, mask;
              int error;
              hbd_ref_advance(model(), n);
              error = hbd_ref_reg_expect(model(), addr, expected, mask);
              `CHECK(((bus.cb.prdata ^ expected) & mask) == 0 && bus.cb.pslverr == (error != 0),
                     ("read of 0x%03x at edge r + %0d: 0x%08x err %0d, 0x%08x err %0d expected",
                      addr, n - r, bus.cb.prdata, bus.cb.pslverr, expected, error))
            end
          end
        end
      end else if (access_state == 1) begin
        access_state = 2;
      end
      if (master == MASTER_RETRY && access_dropped && !restarted && n == restart) begin
        access_state = 1;
        restarted = 1'b1;
      end
      #2 drive_access(write, addr, data, strb);
      if (access_state == 0 && reset_over && (done || master == MASTER_DROP)) break;
      if (n > r + 64) begin
        `CHECK(0, ("access to 0x%03x still open at edge r + 64", addr))
        access_state = 0;
        drive_access(write, addr, data, strb);
        break;
      end
    end
    while (!reset_over) wait_cycles(1);
    check_reset_outputs("after the release", !(target == 0 && write && done));

    if (!done) never_completed++;
    else if (done_edge < r) completed_in_reset++;
    else if (done_edge < r + 2) completed_held++;
    else if (done_edge < r + 3) completed_open++;
    else completed_after++;

    // The open outcome of an early write is told to the model only when the
    // registers show it.
    if (write) begin
      bit told = done && done_edge >= r + 3;
      if (done && done_edge < r + 3) begin
        bit unseen = 1'b1;
        foreach (visible[i]) begin
          rd_raw(visible[i], value);
          if (!model_holds(visible[i], value)) unseen = 1'b0;
        end
        if (unseen) begin
          open_writes_unseen++;
        end else begin
          void'(hbd_ref_apb_write(model(), now(), addr, data, strb));
          open_writes_made++;
          told = 1'b1;
          info($sformatf("write 0x%08x to 0x%03x completed at edge r + %0d was made", data, addr,
                         longint'(done_edge - r)));
        end
      end
      // MODEL_LEN is 0 after the reset, so a load command ends at once with
      // the length cause.
      if (told && addr == REG_CTRL && strb[0] && data[CTRL_LOAD]) wait_load();
      foreach (visible[i]) rd(visible[i]);
    end
    read_every_register();
    reset_offsets(0, 0);
  endtask

  task reset_apb();
    hbd_case c = load_case(case_name("main256"));
    int trial = 0;

    for (int target = 0; target < TARGETS; target++)
      for (int write = 0; write < 2; write++)
        for (int in_setup = 0; in_setup < 2; in_setup++)
          for (int master = 0; master < 3; master++) begin
            apb_trial(target, write != 0, in_setup != 0, master_t'(master), trial % 8 == 5, c);
            trial++;
          end

    info($sformatf("FIGURE interrupted accesses %0d: never completed %0d, completed in reset %0d, at edge r or r + 1 %0d, at r + 2 %0d, from r + 3 %0d",
                   trial, never_completed, completed_in_reset, completed_held, completed_open,
                   completed_after));
    info($sformatf("FIGURE writes completed before edge r + 3: made %0d, not seen %0d; pready in reset high %0d, low %0d",
                   open_writes_made, open_writes_unseen, pready_high_in_reset, pready_low_in_reset));
    `CHECK(falls_seen == trial, ("%0d falls of rst_n seen in %0d trials", falls_seen, trial))
    `CHECK(irq_high_at_fall > 0, ("irq_o was never high when rst_n fell"))
    `CHECK(never_completed > 0 && completed_in_reset > 0 && completed_held > 0 &&
           completed_open > 0 && completed_after > 0,
           ("an outcome class of the interrupted accesses was never reached"))

    bring_up();
    start_traffic(c, 1'b0, 4);
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[1], traffic()));
    closing();
  endtask

  // RELEASE AND ASSERTION AT SUB-CYCLE OFFSETS
  // rst_n rises at offsets from 0 ps to a full period ahead of the edge after
  // it. The specification gives no recovery time, so the window is taken from
  // the layout constraints, which time rst_n as an input arriving 30 % of the
  // period after an edge. A rise at least 70 % of the period ahead of an edge
  // is therefore outside the window and makes that edge r exactly. A later
  // rise may be inside it, where the rule of the specification's Reset section
  // lets either that edge or the next one be edge r. Twelve beats driven from
  // the nominal edge r tell the two apart, because only those from edge r + 2
  // count as stray. Releases outside the window also take a tuser beat at
  // r + 2 and an APB read at r + 3. rst_n falls at offsets too, in mid-frame,
  // during a trigger pulse and with a decision and records in flight, and the
  // outputs must be at their reset values 1 ps after the fall.
  task reset_late_release();
    hbd_case c = load_case(case_name("main256"));
    int period = int'(clock_period());
    int outside = period - period * 3 / 10;
    int rises[$] = '{0, 1, 3, 10, 40, 150, 600, period / 2, outside - 45, outside - 1, outside,
                     outside + 15, period - 400, period - 2, period - 1};
    int falls[$] = '{1, 2, 10, 100, 700, period / 2, 2000, period - 3};
    int inside_trials = 0;

    `CHECK(period > 1000, ("clock period of %0d ps measured", period))

    foreach (rises[t]) begin
      int rise = rises[t];
      int fall = t < falls.size() ? falls[t] : rand_range(1, period - 3);
      int point = t % 3;
      bit in_window = rise < outside;
      bit tuser_probe = !in_window && t % 2 != 0;
      int cycles = t % 4 == 0 ? 1 : rand_range(2, 5);
      beats_t beats;
      longint unsigned r;
      int unsigned stray, shorts, number;
      int tag;
      bit ok;

      bring_up();
      start_traffic(c, point == 1, point == 1 ? 255 : 4);
      tag = send_frame(c.frames[t % c.frames.size()], traffic());
      case (point)
        0: begin
          wait_started(tag);
          wait_cycles(rand_range(200, 15000));
        end
        1: begin
          `WAIT_FOR(ok, pins_port().cb.trigger_o === 1'b1, 200000, "trigger_o to rise")
          wait_cycles(rand_range(0, 200));
        end
        default: begin
          wait_stream();
          wait_cycles(rand_range(5, int'(build.latency) - 10));
        end
      endcase

      for (int i = 0; i < STRAY_BEATS; i++) begin
        beat_t b;
        b.data = 64'h0001_0001_0001_0001 * longint'(i + 1);
        b.user = 0;
        b.last = 0;
        beats.push_back(b);
      end
      if (tuser_probe) begin
        // Ignored tuser at r and r + 1, a short line from r + 2
        beats[0].user = 1;
        beats[1].user = 1;
        beats[1].last = 1;
        beats[2].user = 1;
        beats[9].last = 1;
        beats = beats[0:9];
      end

      reset_offsets(fall, rise);
      watch_fall();
      reset_with(cycles, beats, !in_window);
      r = release_edge();
      if (!in_window) begin
        rd(REG_ID);
        `CHECK(last_access_edge() == r + 3, ("release %0d ps ahead of edge r: first read completed at edge r + %0d, r + 3 wanted",
                                             rise, longint'(last_access_edge() - r)))
      end
      wait_stream();
      wait_cycles(8);

      if (tuser_probe) begin
        rd_value(REG_CNT_SHORT, shorts);
        rd_value(REG_CNT_STRAY, stray);
        rd_value(REG_FRAME_NUM, number);
        ok = shorts == 1 && stray == 0 && number == 1;
        `CHECK(ok, ("release %0d ps ahead of edge r, tuser at r + 2: CNT_SHORT %0d, CNT_STRAY %0d and FRAME_NUM %0d, 1, 0 and 1 expected",
                    rise, shorts, stray, number))
        if (ok) outside_exact++;
      end else if (!in_window) begin
        rd_value(REG_CNT_STRAY, stray);
        ok = stray == STRAY_BEATS - 2;
        `CHECK(ok, ("release %0d ps ahead of edge r: CNT_STRAY %0d, %0d expected", rise, stray,
                    STRAY_BEATS - 2))
        if (ok) outside_exact++;
      end else begin
        inside_trials++;
        rd_raw(REG_CNT_STRAY, stray);
        if (stray == STRAY_BEATS - 2) begin
          inside_from_r++;
        end else if (stray == STRAY_BEATS - 3) begin
          // The block ran from one edge later than the model, which counted
          // one more stray beat. A counter clear puts the two together again.
          inside_from_next++;
          ctrl(CTRL_CNT_CLR);
        end else begin
          `CHECK(0, ("release %0d ps ahead of edge r: CNT_STRAY %0d, %0d or %0d expected", rise,
                     stray, STRAY_BEATS - 2, STRAY_BEATS - 3))
        end
        info($sformatf("release %0d ps ahead of edge r, inside the window: CNT_STRAY %0d", rise, stray));
      end
      check_reset_outputs("after the release");
      read_every_register();
    end
    reset_offsets(0, 0);

    info($sformatf("FIGURE releases inside the window %0d: from edge r %0d, from edge r + 1 %0d; outside %0d, from edge r %0d",
                   inside_trials, inside_from_r, inside_from_next, rises.size() - inside_trials,
                   outside_exact));
    info($sformatf("FIGURE falls %0d: irq_o high at %0d, trigger_o high at %0d", falls_seen,
                   irq_high_at_fall, trigger_high_at_fall));
    `CHECK(falls_seen == rises.size(), ("%0d falls of rst_n seen in %0d trials", falls_seen, rises.size()))
    `CHECK(trigger_high_at_fall > 0, ("trigger_o was never high when rst_n fell"))
    `CHECK(irq_high_at_fall > 0, ("irq_o was never high when rst_n fell"))

    bring_up();
    start_traffic(c, 1'b0, 4);
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[1], traffic()));
    closing();
  endtask

  // RESET PULSE BETWEEN EDGES
  // rst_n falls and rises again within one cycle, so no edge samples it low.
  // Asserting rst_n resets the block at once, and edge r is the first edge
  // after the rise. Each pulse comes in mid-frame while the last frame's
  // trigger pulse of 255 cycles is high, with its records held on one write
  // channel, and on some trials with a load reading. The outputs must be at their
  // reset values 1 ps after the fall (the env checks edges r to r + 2), and
  // m_axi_arvalid must stay low until the next load, since only loads and
  // injections read. A rise outside the recovery window, taken from the
  // layout constraints as in reset_late_release, makes the next edge r
  // exactly, so beats are driven from r with a tuser probe on some trials
  // and an APB read must complete at r + 3. A rise inside it may make the
  // edge after that r, so those releases send their beats only from r + 4
  // and must count every one as stray. Every register must then read its
  // reset value, and frames after the pulses are scored and recorded as the
  // model says.
  function bit write_open();
    virtual hbd_axi_wr_if axi = axi_wr_port();
    return axi.cb.awvalid || axi.cb.wvalid || axi.cb.bready;
  endfunction

  function bit read_open();
    virtual hbd_axi_rd_if read_port = axi_rd_port();
    return read_port != null && read_port.cb.arvalid;
  endfunction

  task reset_pulse();
    hbd_case c = load_case(case_name("main256"));
    virtual hbd_pins_if pins = pins_port();
    virtual hbd_axi_rd_if read_port = axi_rd_port();
    int period = int'(clock_period());
    int outside = period - period * 3 / 10;
    // ps ahead of the edge after the pulse
    int falls[$] = '{period - 2, period - 2, period - 50, outside + 200, period / 2 + 1, 1500, 3,
                     period - 2};
    int rises[$] = '{period - 3, outside, outside + 100, outside, period / 2, 200, 1, 1};
    int trials = 10;
    int holds[3] = '{1, 2, 4};  // AWREADY low, WREADY low, BVALID held
    int inside_trials = 0;
    longint unsigned pulses_before = reset_pulses();

    `CHECK(period > 1000, ("clock period of %0d ps measured", period))
    if (read_port == null) begin
      check_fail("no handle on the AXI read port");
      return;
    end
    while (falls.size() < trials) begin
      int rise = rand_range(1, period - 3);
      falls.push_back(rand_range(rise + 1, period - 2));
      rises.push_back(rise);
    end

    for (int t = 0; t < trials; t++) begin
      int fall = falls[t];
      int rise = rises[t];
      bit in_window = rise < outside;
      bit tuser_probe = !in_window && t % 2 != 0;
      bit with_load = t % 3 == 2;
      bit watching = 1'b1;
      longint unsigned fall_edge = 0;
      beats_t beats;
      longint unsigned r;
      int unsigned stray, shorts, number;
      int tag;
      bit ok;

      bring_up();
      start_traffic(c, 1'b1, 255);
      // The last frame's records are decided ahead of its trigger, so one
      // write channel is held to keep them in flight through the pulse.
      write_hold(holds[t % 3]);
      void'(send_frame(c.frames[t % c.frames.size()], back_to_back(rand_range(1, 40))));
      tag = send_frame(c.frames[(t + 1) % c.frames.size()], traffic());
      `WAIT_FOR(ok, pins.cb.trigger_o === 1'b1, 200000, "trigger_o to rise")
      if (with_load) begin
        mem_put(IMAGE_B, c.ens[1].image);
        wr(REG_MODEL_ADDR, IMAGE_B);
        wr(REG_MODEL_LEN, c.ens[1].image.size());
        ctrl(CTRL_LOAD);
        for (int i = 0; i < 2000 && !read_open(); i++) wait_cycles(1);
      end else begin
        for (int i = 0; i < 300 && !write_open(); i++) wait_cycles(1);
        wait_cycles(rand_range(0, 150));
      end
      if (frame_number(tag) != 0 && !stream_idle()) mid_frame_at_fall++;

      if (!in_window) begin
        for (int i = 0; i < STRAY_BEATS; i++) beats.push_back(plain_beat_of(i));
        if (tuser_probe) begin
          // Ignored tuser at r and r + 1, a short line from r + 2
          beats[0].user = 1;
          beats[1].user = 1;
          beats[1].last = 1;
          beats[2].user = 1;
          beats[9].last = 1;
          beats = beats[0:9];
        end
      end

      // Outputs 1 ps before and 1 ps after the fall, then arvalid at every
      // edge until the registers are read back
      fork
        begin
          virtual hbd_axi_wr_if axi = axi_wr_port();
          #(period - fall - 1);
          if (pins.trigger_o === 1'b1) trigger_high_at_fall++;
          if (axi.awvalid === 1'b1 || axi.wvalid === 1'b1 || axi.bready === 1'b1)
            record_open_at_fall++;
          if (read_port.arvalid === 1'b1) arvalid_high_at_fall++;
          @(negedge pins.rst_n);
          fall_edge = now();
          #1;
          falls_seen++;
          check_reset_outputs("1 ps after a pulse of rst_n fell");
          while (watching) begin
            @(edge_event);
            if (watching && read_port.cb.arvalid !== 1'b0) reads_after_release++;
          end
        end
      join_none

      hbd_tb_env_pkg::reset_pulse(fall, rise, beats, !in_window);
      write_hold(0);
      r = release_edge();
      `CHECK(fall_edge != 0 && r == fall_edge + 1,
             ("pulse fell after edge %0d, edge r taken as %0d", fall_edge, r))
      if (!in_window) begin
        rd(REG_ID);
        `CHECK(last_access_edge() == r + 3,
               ("pulse %0d to %0d ps ahead of edge r: first read completed at edge r + %0d, r + 3 wanted",
                fall, rise, longint'(last_access_edge() - r)))
      end else begin
        for (int i = 0; i < STRAY_BEATS; i++) beats.push_back(plain_beat_of(i));
        void'(send_beats(beats, stream_opts()));
      end
      wait_stream();
      if (!in_window)
        `CHECK(last_beat_edge(release_item()) == r + u64_t'(beats.size() - 1),
               ("pulse %0d to %0d ps ahead of edge r: last of %0d release beats at edge r + %0d",
                fall, rise, beats.size(), longint'(last_beat_edge(release_item()) - r)))
      wait_cycles(8);

      rd_value(REG_CNT_STRAY, stray);
      rd_value(REG_CNT_SHORT, shorts);
      rd_value(REG_FRAME_NUM, number);
      if (tuser_probe) begin
        ok = shorts == 1 && stray == 0 && number == 1;
        `CHECK(ok, ("pulse %0d to %0d ps ahead of edge r, tuser at r + 2: CNT_SHORT %0d, CNT_STRAY %0d and FRAME_NUM %0d, 1, 0 and 1 expected",
                    fall, rise, shorts, stray, number))
      end else begin
        int unsigned expected = in_window ? STRAY_BEATS : STRAY_BEATS - 2;
        ok = shorts == 0 && stray == expected && number == 0;
        `CHECK(ok, ("pulse %0d to %0d ps ahead of edge r: CNT_SHORT %0d, CNT_STRAY %0d and FRAME_NUM %0d, 0, %0d and 0 expected",
                    fall, rise, shorts, stray, number, expected))
      end
      if (in_window) inside_trials++;
      else if (ok) outside_exact++;
      check_reset_outputs("after the release");
      read_every_register();
      watching = 1'b0;
    end

    info($sformatf("FIGURE pulses %0d (%0d with the rise inside the window): mid-frame %0d, trigger_o high %0d, record burst open %0d, read burst open %0d",
                   trials, inside_trials, mid_frame_at_fall, trigger_high_at_fall,
                   record_open_at_fall, arvalid_high_at_fall));
    `CHECK(reset_pulses() - pulses_before == u64_t'(trials),
           ("the env made %0d pulses in %0d trials", reset_pulses() - pulses_before, trials))
    `CHECK(falls_seen == trials, ("%0d falls of rst_n seen in %0d trials", falls_seen, trials))
    `CHECK(mid_frame_at_fall == trials, ("%0d of %0d pulses came in mid-frame", mid_frame_at_fall, trials))
    `CHECK(trigger_high_at_fall > 0, ("trigger_o was never high when rst_n fell"))
    `CHECK(record_open_at_fall > 0, ("no record burst was open when rst_n fell"))
    `CHECK(arvalid_high_at_fall > 0, ("m_axi_arvalid was never high when rst_n fell"))
    `CHECK(reads_after_release == 0,
           ("m_axi_arvalid high at %0d edges between a pulse and the next load", reads_after_release))
    `CHECK(outside_exact == trials - inside_trials,
           ("%0d of %0d releases outside the window were exact", outside_exact, trials - inside_trials))

    bring_up();
    start_traffic(c, 1'b0, 4);
    void'(send_frame(c.frames[0], traffic()));
    void'(send_frame(c.frames[1], traffic()));
    closing();
  endtask

  function beat_t plain_beat_of(int i);
    beat_t b;
    b.data = 64'h0001_0001_0001_0001 * longint'(i + 1);
    b.user = 0;
    b.last = 0;
    return b;
  endfunction

  task closing();
    int unsigned regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_LOAD_STATUS, REG_INJ_STATUS,
                             REG_FRAME_NUM, REG_RING_WR, REG_RING_RD, REG_REC_INFLIGHT,
                             REG_MODEL_ID0, REG_MODEL_ID1};
    closing_sequence(regs, 1);
    `CHECK(records_checked() > 0, ("no record was checked after the resets"))
  endtask

endclass
