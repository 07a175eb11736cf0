class hbd_tests_base;

  // MEMORY MAP
  localparam int unsigned IMAGE_A = 32'h0010_0000;
  localparam int unsigned IMAGE_B = 32'h0018_0000;
  localparam int unsigned INJECT = 32'h0040_0000;
  localparam int unsigned RING = 32'h0080_0000;
  localparam int unsigned RING_SLOTS = 1024;

  // CLASS THRESHOLDS
  localparam int unsigned NEVER_HIT = 32'h7FFF_FFFF;
  localparam int unsigned ALWAYS_HIT = 32'h8000_0000;

  longint unsigned timestamp_load;  // TS_LOAD_HI:TS_LOAD_LO written by bring_up

  // BUILD AND CASES
  function bit small_build();
    return build.tile_max == 64;
  endfunction

  function string case_name(string suffix);
    return {small_build() ? "top_small_" : "top_default_", suffix};
  endfunction

  // SOFTWARE STEPS
  task bring_up(int unsigned ring_slots = RING_SLOTS);
    rd(REG_ID);
    wr(REG_TS_LOAD_LO, timestamp_load[31:0]);
    wr(REG_TS_LOAD_HI, timestamp_load[63:32]);
    ctrl(CTRL_TS_LOAD);
    wr(REG_IRQ_ENABLE, (32'd1 << IRQ_W) - 1);
    if (ring_slots != 0) begin
      ring_setup(RING, ring_slots);
      ring_reader(300);
    end
  endtask

  virtual task wait_load();
    longint unsigned start = now();
    int unsigned status;

    wait_cycles(16);
    rd_raw(REG_STATUS, status);
    while ((status & (32'd1 << STAT_LOAD_BUSY)) != 0) begin
      if (now() - start > 600000) begin
        `CHECK(0, ("load still busy after %0d cycles", now() - start))
        return;
      end
      wait_cycles(32);
      rd_raw(REG_STATUS, status);
    end
    hbd_ref_load_done(model(), last_access_edge());
    rd(REG_STATUS);
    rd(REG_LOAD_STATUS);
  endtask

  // A non-zero length is written to MODEL_LEN in place of the image size
  task load(int unsigned addr, bytes_t image, int unsigned length = 0);
    mem_put(addr, image);
    wr(REG_MODEL_ADDR, addr);
    wr(REG_MODEL_LEN, length != 0 ? length : image.size());
    ctrl(CTRL_LOAD);
    wait_load();
  endtask

  task wait_inject(longint unsigned timeout);
    longint unsigned start = now();
    int unsigned status;

    wait_cycles(16);
    rd_value(REG_STATUS, status);
    while ((status & (32'd1 << STAT_INJ_ACTIVE)) != 0) begin
      if (now() - start > timeout) begin
        `CHECK(0, ("injection still active after %0d cycles", timeout))
        return;
      end
      wait_cycles(64);
      rd_value(REG_STATUS, status);
    end
    hbd_ref_inject_done(model(), last_access_edge());
    wait_cycles(build.latency + 300);
    rd(REG_STATUS);
    rd(REG_INJ_STATUS);
  endtask

  task settle();
    wait_stream();
    wait_cycles(build.latency + 300);
  endtask

  task wait_started(int tag);
    bit ok;
    `WAIT_FOR(ok, frame_number(tag) != 0, 20000000, "a frame to start")
  endtask

  task wait_until(longint unsigned edge_n);
    if (edge_n > now()) wait_cycles(edge_n - now());
  endtask

  // CLOSING CHECKS
  task closing_sequence(int unsigned regs[$], bit read_live);
    settle();
    drain(400000);
    wait_cycles(600);
    ring_reader_stop();
    wait_cycles(400);
    foreach (regs[i]) rd(regs[i]);
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) rd(a);
    if (read_live)
      for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) rd(a + REG_LIVE_OFS);
    `CHECK(triggers_seen() == triggers_expected(),
           ("trigger_o rose %0d times, the model expected %0d", triggers_seen(), triggers_expected()))
    `CHECK(tready_low_cycles() == 0, ("tready was low in %0d cycles", tready_low_cycles()))
  endtask

  // STIMULUS
  function stream_opts_t traffic();
    stream_opts_t o = stream_opts();
    o.p_idle = 0.05;
    o.line_gap = rand_range(0, 6);
    o.after = rand_range(20, 400);
    return o;
  endfunction

  function stream_opts_t back_to_back(int idle = 1);
    stream_opts_t o = stream_opts();
    o.after = idle;
    return o;
  endfunction

  // Top-left corner of a frame
  function hbd_frame crop(hbd_frame f, int side);
    hbd_frame out = new(side, side);
    out.pix = new[side * side];
    for (int y = 0; y < side; y++)
      for (int x = 0; x < side; x++) out.pix[y * side + x] = f.pix[y * f.w + x];
    return out;
  endfunction

  // Every channel is ready and the latencies are fixed, so internal events
  // come at the same edge each time the same stimulus is repeated.
  function bus_cfg_t steady_bus(int rd_latency);
    bus_cfg_t b = bus_config();
    b.ar = 1.0;
    b.r = 1.0;
    b.aw = 1.0;
    b.w = 1.0;
    b.rd_lat_min = rd_latency;
    b.rd_lat_max = rd_latency;
    b.wr_lat_min = 3;
    b.wr_lat_max = 3;
    return b;
  endfunction

  // MODEL IMAGES
  static function void put_word(ref bytes_t b, input int at, input int unsigned w);
    for (int i = 0; i < 4; i++) b[at + i] = 8'(w >> (8 * i));
  endfunction

  static function void seal(ref bytes_t image);
    bytes_t covered = new[image.size() - 16](image);
    put_word(image, image.size() - 16, hbd_tb_crc32(covered));
  endfunction

endclass
