typedef struct {
  int rmode;
  int k;
  int n;
  int twidth;
  longint tile_log2;  // overrides of the case's geometry
  longint tiles_x;
  longint tiles_y;
  longint grid_x0;
  longint grid_y0;
  longint width;
  longint height;
  longint bright_thr;
  bit all_hit;  // class thresholds at the most negative value, so every tile hits
} set_opts_t;

class hbd_tests_main;
  // MEMORY MAP OF THE TESTS
  localparam int unsigned IMAGE_A = 32'h0010_0000;
  localparam int unsigned IMAGE_B = 32'h0018_0000;
  localparam int unsigned IMAGE_C = 32'h0020_0000;
  localparam int unsigned INJECT = 32'h0040_0000;
  localparam int unsigned RING = 32'h0080_0000;
  localparam int unsigned RING_SLOTS = 1024;

  function longint unsigned budget(string name);
    case (name)
      "smoke": return 2000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "smoke": smoke();
      default: ;
    endcase
  endtask

  function int unsigned all_irqs();
    return (32'd1 << IRQ_W) - 1;
  endfunction

  // BRING-UP
  task bring_up(int unsigned ring_slots = RING_SLOTS, longint unsigned reader_period = 300);
    const longint unsigned ts0 = 64'h0000_0002_0000_1000;
    longint unsigned loaded, at, ts, want;
    int unsigned lo, hi;
    rd(REG_ID);
    rd(REG_BUILD0);
    rd(REG_BUILD1);
    wr(REG_TS_LOAD_LO, ts0[31:0]);
    wr(REG_TS_LOAD_HI, ts0[63:32]);
    ctrl(CTRL_TS_LOAD);
    loaded = last_access_edge();

    // The counter holds ts0 in the cycle after the write edge and counts every
    // cycle. A read shows the value of its access cycle or the one before.
    rd_raw(REG_TS_LO, lo);
    at = last_access_edge();
    rd_raw(REG_TS_HI, hi);
    ts = {hi, lo};
    want = ts0 + (at - 1 - loaded);
    `CHECK(ts == want || ts + 1 == want, ("timestamp 0x%016x read at edge %0d, expected 0x%016x",
                                          ts, at, want))
    wr(REG_IRQ_ENABLE, all_irqs());
    if (ring_slots != 0) begin
      ring_setup(RING, ring_slots);
      ring_reader(reader_period);
    end
  endtask

  // MODEL STORE
  // Polls STATUS like software and tells the model when LOAD_BUSY fell.
  task wait_load(longint unsigned timeout = 400000);
    longint unsigned start = now();
    int unsigned s;
    wait_cycles(16);
    forever begin
      rd_raw(REG_STATUS, s);
      if ((s & (32'd1 << STAT_LOAD_BUSY)) == 0) break;
      if (now() - start > timeout) begin
        check(0, $sformatf("load still busy after %0d cycles", timeout));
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

  // SHADOWED SET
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
    o.all_hit = 1'b0;
    return o;
  endfunction

  function longint pick(longint override_value, longint value);
    return override_value >= 0 ? override_value : value;
  endfunction

  task write_set(hbd_case c, hbd_ensemble e, set_opts_t o);
    wr(REG_FRAME_W, 32'(pick(o.width, c.width)));
    wr(REG_FRAME_H, 32'(pick(o.height, c.height)));
    wr(REG_TILE_LOG2, 32'(pick(o.tile_log2, c.value("tile_log2"))));
    wr(REG_GRID_X0, 32'(pick(o.grid_x0, c.value("grid_x0"))));
    wr(REG_GRID_Y0, 32'(pick(o.grid_y0, c.value("grid_y0"))));
    wr(REG_TILES_X, 32'(pick(o.tiles_x, c.value("tiles_x"))));
    wr(REG_TILES_Y, 32'(pick(o.tiles_y, c.value("tiles_y"))));
    wr(REG_PEDESTAL, 32'(c.value("pedestal")));
    wr(REG_SAT_LEVEL, 32'(c.value("sat_level")));
    wr(REG_BRIGHT_THR, 32'(pick(o.bright_thr, c.value("bright_thr"))));
    for (int i = 0; i < 4; i++) begin
      int unsigned thr = e != null ? e.thr[i] : RST_CLASS_THR;
      wr(REG_CLASS_THR0 + 4 * i, o.all_hit ? 32'h8000_0000 : thr);
    end
    wr(REG_PERSIST, (o.k << PERSIST_K_LSB) | (o.n << PERSIST_N_LSB));
    wr(REG_RECORD_MODE, o.rmode);
    wr(REG_TRIG_WIDTH, o.twidth);
  endtask

  // CLOSING CHECKS
  task final_registers();
    int unsigned regs[16] = '{REG_ID, REG_BUILD0, REG_BUILD1, REG_STATUS, REG_IRQ_STATUS,
                              REG_IRQ_ENABLE, REG_LOAD_STATUS, REG_INJ_STATUS, REG_FRAME_NUM,
                              REG_MODEL_ID0, REG_MODEL_ID1, REG_RING_BASE, REG_RING_SIZE,
                              REG_RING_WR, REG_RING_RD, REG_REC_INFLIGHT};
    int unsigned status, enable;
    foreach (regs[i]) rd(regs[i]);
    for (int unsigned a = REG_CNT_ACCEPTED; a <= REG_CNT_DECIDED; a += 4) rd(a);
    for (int unsigned a = REG_FRAME_W; a <= REG_TRIG_WIDTH; a += 4) rd(a + REG_LIVE_OFS);

    // irq_o follows IRQ_STATUS & IRQ_ENABLE, and drops once the status is cleared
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

  // Lets the stream, the pipeline and the recorder run dry, then compares
  // every register the model predicts.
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

  function stream_opts_t traffic(real p_idle = 0.05);
    stream_opts_t o = stream_opts();
    o.p_idle = p_idle;
    o.line_gap = rand_range(0, 6);
    o.after = rand_range(20, 400);
    return o;
  endfunction

  function bit small_build();
    return build.tile_max == 64;
  endfunction

  function string case_name(string suffix);
    string prefix = small_build() ? "top_small_" : build.tile_max == 256 ? "top_middle_" :
        build.tile_max == 1024 ? "top_large_" : "top_default_";
    return {prefix, suffix};
  endfunction

  task start_case(hbd_case c, hbd_ensemble e, int unsigned image, set_opts_t o);
    load(image, e.image);
    write_set(c, e, o);
    wr(REG_CTRL, (32'd1 << CTRL_APPLY) | (32'd1 << CTRL_SWAP) | (32'd1 << CTRL_HIST_CLR));
  endtask

  // SMOKE
  task smoke();
    hbd_case c = load_case(case_name("main256"));
    bring_up();
    start_case(c, c.ens[0], IMAGE_A, set_opts());
    void'(send_frame(c.frames[0], traffic(0.0)));
    void'(send_frame(c.frames[1], traffic(0.0)));
    finish();
  endtask
endclass
