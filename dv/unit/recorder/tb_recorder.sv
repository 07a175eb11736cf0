// Unit testbench of hbd_recorder with an AXI4 write slave and a record model.
module tb_recorder;

  localparam int PIXEL_W = 16;
  localparam int TILE_MAX = 512;
  localparam int LANES = 16;
  localparam int TREES = 256;
  localparam int DEPTH = 6;

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BUF_RECORDS = 9;  // record buffer size from the specification
  localparam int WATCHDOG = 2_000_000;
  localparam logic [31:0] RING_BASE = 32'h8004_0000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic er_valid = 1'b0;
  logic er_kind = 1'b0;
  logic [ER_W-1:0] er_data = '0;
  logic [31:0] ring_base = RING_BASE;
  logic [15:0] ring_size = 16'd64;
  logic [15:0] ring_rd = 16'd0;
  logic ring_cfg_wr = 1'b0;
  logic [15:0] rec_ring_wr;
  logic [4:0] rec_free;
  logic [4:0] rec_inflight;
  logic rec_busy;
  logic awvalid;
  logic awready = 1'b0;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awid;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready = 1'b0;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic bvalid = 1'b0;
  logic bready;
  logic [1:0] bresp = 2'b00;
  logic ev_made;
  logic ev_written;
  logic ev_overflow;
  logic ev_failed;

  hbd_recorder #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .er_valid       (er_valid),
      .er_kind        (er_kind),
      .er_data        (er_data),
      .reg_ring_base  (ring_base),
      .reg_ring_size  (ring_size),
      .reg_ring_rd    (ring_rd),
      .reg_ring_cfg_wr(ring_cfg_wr),
      .rec_ring_wr    (rec_ring_wr),
      .rec_free       (rec_free),
      .rec_inflight   (rec_inflight),
      .rec_busy       (rec_busy),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awid     (awid),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bresp    (bresp),
      .m_axi_bid      (4'd0),
      .ev_rec_made    (ev_made),
      .ev_rec_written (ev_written),
      .ev_rec_overflow(ev_overflow),
      .ev_rec_failed  (ev_failed)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d]: %s", cycle, what);
    end
  endtask

  // RESULTS
  typedef struct {
    bit kind;  // ER_TILE or ER_FRAME
    logic [31:0] frame;
    logic [63:0] ts;
    logic [31:0] model;
    logic [5:0] tile;
    logic [1:0] cls;
    logic [6:0] tcount;
    logic bank;
    logic [7:0] flags;
    logic [31:0] fflags;
    logic [15:0] phist;
    logic [SCORE_W-1:0] score[CLASSES];
    logic [FEAT_W-1:0] feat[FEATURES];
    logic [1:0] rmode;
  } result_t;

  function automatic result_t random_result(input bit kind, input logic [1:0] rmode,
                                            input logic [7:0] flags);
    result_t r;
    r.kind = kind;
    r.frame = $urandom();
    r.ts = {$urandom(), $urandom()};
    r.model = $urandom();
    r.tile = 6'($urandom());
    r.cls = 2'($urandom());
    r.tcount = 7'($urandom_range(64, 1));
    r.bank = 1'($urandom());
    r.flags = flags;
    r.fflags = $urandom();
    r.phist = 16'($urandom());
    for (int c = 0; c < CLASSES; c++) r.score[c] = SCORE_W'({$urandom(), $urandom()});
    for (int i = 0; i < FEATURES; i++) r.feat[i] = FEAT_W'($urandom());
    r.rmode = rmode;
    return r;
  endfunction

  function automatic logic [ER_W-1:0] pack_result(input result_t r);
    logic [ER_W-1:0] d = '0;
    d[ER_FRAME_LSB+:32] = r.frame;
    d[ER_TS_LSB+:64] = r.ts;
    d[ER_MODEL_LSB+:32] = r.model;
    d[ER_TILE_LSB+:TILE_IDX_W] = r.tile;
    d[ER_CLASS_LSB+:CLASS_W] = r.cls;
    d[ER_TCOUNT_LSB+:TCOUNT_W] = r.tcount;
    d[ER_BANK] = r.bank;
    d[ER_FLAGS_LSB+:8] = r.flags;
    d[ER_FFLAGS_LSB+:FEATURES] = r.fflags;
    d[ER_PHIST_LSB+:PERSIST_W] = r.phist;
    for (int c = 0; c < CLASSES; c++) d[ER_SCORE_LSB+c*SCORE_W+:SCORE_W] = r.score[c];
    for (int i = 0; i < FEATURES; i++) d[ER_VEC_LSB+i*FEAT_W+:FEAT_W] = r.feat[i];
    d[ER_RMODE_LSB+:2] = r.rmode;
    return d;
  endfunction

  // Which results make a record (Records, RECORD_MODE)
  function automatic bit wants_record(input result_t r);
    logic [1:0] mode = r.rmode;
    if (r.flags[0] && mode == 2'd0) mode = 2'd1;  // injected frames treat mode 0 as mode 1
    if (r.kind == ER_TILE) return mode == 2'd2;
    return mode != 2'd0 || r.flags[3];
  endfunction

  // RECORD LAYOUT MODEL
  typedef logic [2047:0] image_t;  // beat b in bits 128b+127:128b

  function automatic image_t record_image(input result_t r);
    logic [31:0] w[64];
    image_t img;
    for (int i = 0; i < 64; i++) w[i] = 32'd0;
    w[0] = {6'd0, r.cls, 2'd0, r.tile, r.flags, (r.kind == ER_FRAME) ? 8'd2 : 8'd1};
    w[1] = r.frame;
    w[2] = r.ts[31:0];
    w[3] = r.ts[63:32];
    w[4] = r.model;
    w[5] = {23'd0, r.bank, 1'b0, r.tcount};
    w[6] = r.fflags;
    w[7] = (r.kind == ER_FRAME) ? {16'd0, r.phist} : 32'd0;
    for (int c = 0; c < CLASSES; c++) w[8+c] = 32'(signed'(r.score[c]));
    for (int i = 0; i < FEATURES; i++) w[16+i] = 32'(signed'(r.feat[i]));
    for (int b = 0; b < 16; b++) img[128*b+:128] = {w[4*b+3], w[4*b+2], w[4*b+1], w[4*b]};
    return img;
  endfunction

  // RING AND BUFFER MODEL
  // Records expected on the bus, in order, and the pointers software sees.
  result_t expect_q[$];
  int unsigned model_wr = 0;
  int unsigned accepted_total = 0;
  int unsigned completed_total = 0;
  int exp_made = 0;
  int exp_overflow = 0;
  int exp_written = 0;
  int exp_failed = 0;
  int seen_made = 0;
  int seen_overflow = 0;
  int seen_written = 0;
  int seen_failed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_made     <= seen_made + int'(ev_made);
      seen_overflow <= seen_overflow + int'(ev_overflow);
      seen_written  <= seen_written + int'(ev_written);
      seen_failed   <= seen_failed + int'(ev_failed);
    end
  end

  function automatic int unsigned ring_free_slots();
    int unsigned size = 32'(ring_size);
    if (size == 0) return 0;
    return (int'(ring_rd) - int'(model_wr) - 1 + 2 * int'(size)) % size;
  endfunction

  // Drive one result for one cycle, starting at the current negedge. A call
  // made right after another gives results in consecutive cycles. The
  // outcome is predicted from the buffer and ring occupancy that the
  // specification defines, so a scenario that expects drops must leave no
  // response in flight when it sends.
  task automatic send_result(input result_t r);
    bit wants = wants_record(r);
    int unsigned buffered = accepted_total - completed_total;
    er_valid = 1'b1;
    er_kind  = r.kind;
    er_data  = pack_result(r);
    if (wants) begin
      exp_made++;
      if (buffered >= BUF_RECORDS || ring_free_slots() <= buffered) begin
        exp_overflow++;
      end else begin
        accepted_total++;
        expect_q.push_back(r);
      end
    end
    @(negedge clk);
    er_valid = 1'b0;
    er_data  = {ER_W{1'bx}};
  endtask

  // AXI WRITE SLAVE
  int p_awready = 100;
  int p_wready = 100;
  int b_delay_min = 0;
  int b_delay_max = 2;
  bit stall = 1'b0;
  int unsigned burst_index = 0;
  int unsigned fail_bursts[$];
  logic [127:0] mem[int unsigned];
  image_t slot_image[int unsigned];  // last record written with OKAY per slot

  logic [31:0] aw_q[$];
  image_t w_q[$];
  image_t w_cur;
  int w_count = 0;
  bit b_fired = 1'b0;
  int b_wait = -1;
  logic [31:0] b_addr;
  image_t b_data;

  function automatic bit fail_this(input int unsigned index);
    foreach (fail_bursts[i]) if (fail_bursts[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  task automatic score_burst(input logic [31:0] addr, input image_t data, input logic [1:0] resp);
    result_t r;
    image_t img;
    bit same = 1'b1;
    int unsigned slot;
    if (expect_q.size() == 0) begin
      check(1'b0, $sformatf("burst to %h with no record expected", addr));
      return;
    end
    r   = expect_q.pop_front();
    img = record_image(r);
    check(addr == RING_BASE + 32'(256 * model_wr), $sformatf(
          "burst address %h, expected slot %0d", addr, model_wr));
    for (int b = 0; b < 16; b++) begin
      if (data[128*b+:128] !== img[128*b+:128]) begin
        same = 1'b0;
        $display("  beat %0d: got %h expected %h", b, data[128*b+:128], img[128*b+:128]);
      end
    end
    check(same, $sformatf("record bytes at slot %0d (frame %h)", model_wr, r.frame));
    completed_total++;
    if (resp == 2'b00) begin
      exp_written++;
      slot = model_wr;
      slot_image[slot] = img;
      model_wr = (model_wr + 1) % 32'(ring_size);
    end else begin
      exp_failed++;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b0;
      b_fired = 1'b0;
      b_wait  = -1;
      w_count = 0;
      aw_q.delete();
      w_q.delete();
    end else begin
      awready = !stall && ($urandom_range(99) < p_awready);
      wready  = !stall && ($urandom_range(99) < p_wready);
      if (awvalid && awready) aw_q.push_back(awaddr);
      if (wvalid && wready) begin
        w_cur[128*w_count+:128] = wdata;
        w_count++;
        if (wlast) begin
          check(w_count == 16, $sformatf("burst of %0d beats", w_count));
          w_q.push_back(w_cur);
          w_count = 0;
        end
      end

      // A handshake seen at the previous negedge completed at the edge
      // between, so that response is taken down first.
      if (b_fired) begin
        bvalid  = 1'b0;
        b_fired = 1'b0;
      end
      if (!bvalid) begin
        if (b_wait < 0 && aw_q.size() > 0 && w_q.size() > 0) begin
          b_addr = aw_q[0];
          aw_q.delete(0);
          b_data = w_q[0];
          w_q.delete(0);
          for (int b = 0; b < 16; b++) mem[b_addr+32'(16*b)] = b_data[128*b+:128];
          b_wait = $urandom_range(b_delay_max, b_delay_min);
        end
        if (b_wait == 0) begin
          bvalid = 1'b1;
          bresp  = fail_this(burst_index) ? (burst_index[0] ? 2'b11 : 2'b10) : 2'b00;
          burst_index++;
          b_wait = -1;
        end else if (b_wait > 0) begin
          b_wait--;
        end
      end
      if (bvalid && bready) begin
        b_fired = 1'b1;
        score_burst(b_addr, b_data, bresp);
      end
    end
  end

  // SOFTWARE
  bit consume = 1'b0;
  int consume_period = 40;

  always @(negedge clk) begin
    if (rst_n && consume && (cycle % 64'(consume_period) == 0)) ring_rd = rec_ring_wr;
  end

  task automatic configure_ring(input int unsigned size);
    @(negedge clk);
    ring_size   = 16'(size);
    ring_cfg_wr = 1'b1;
    @(negedge clk);
    ring_cfg_wr = 1'b0;
    ring_rd     = 16'd0;
    model_wr    = 0;
    mem.delete();
    slot_image.delete();
  endtask

  task automatic wait_idle(input string phase);
    int guard = 0;
    while ((rec_busy || expect_q.size() != 0 || bvalid || b_fired) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    repeat (4) @(negedge clk);
    check(guard < 200000, {phase, ": recorder drained"});
  endtask

  task automatic check_counts(input string phase);
    check(seen_made == exp_made, $sformatf(
          "%s: records made %0d, expected %0d", phase, seen_made, exp_made));
    check(seen_overflow == exp_overflow, $sformatf(
          "%s: overflow %0d, expected %0d", phase, seen_overflow, exp_overflow));
    check(seen_written == exp_written, $sformatf(
          "%s: written %0d, expected %0d", phase, seen_written, exp_written));
    check(seen_failed == exp_failed, $sformatf(
          "%s: failed %0d, expected %0d", phase, seen_failed, exp_failed));
    check(rec_inflight == 0 && !rec_busy && rec_free == 5'(BUF_RECORDS), {
          phase, ": idle with an empty buffer"});
    check(rec_ring_wr == 16'(model_wr), $sformatf(
          "%s: RING_WR %0d, expected %0d", phase, rec_ring_wr, model_wr));
  endtask

  // SCENARIOS
  // Every tile at T = 64 with 8 tiles across: a band's tiles end 16 cycles
  // apart on its last line and a band takes 64 lines of 128 beats.
  task automatic every_tile_frames(input int frames, input int bands);
    result_t r;
    for (int f = 0; f < frames; f++) begin
      for (int band = 0; band < bands; band++) begin
        for (int t = 0; t < 8; t++) begin
          r = random_result(ER_TILE, RMODE_TILE, 8'($urandom()) & 8'hF6);
          r.tile = 6'(band * 8 + t);
          send_result(r);
          if (t < 7) repeat (15) @(negedge clk);
        end
        if (band == bands - 1) begin
          r = random_result(ER_FRAME, RMODE_TILE, 8'($urandom()) & 8'hFE);
          send_result(r);
        end
        repeat (8192 - 7 * 16 - 2) @(negedge clk);
      end
    end
  endtask

  task automatic mode_mix(input int count);
    result_t r;
    for (int i = 0; i < count; i++) begin
      r = random_result(1'($urandom()), 2'($urandom_range(2)), 8'($urandom()));
      send_result(r);
      repeat (60) @(negedge clk);
    end
  endtask

  task automatic spaced_frames(input int count, input int gap);
    result_t r;
    for (int i = 0; i < count; i++) begin
      r = random_result(ER_FRAME, RMODE_FRAME, 8'($urandom()) & 8'hFE);
      send_result(r);
      repeat (gap) @(negedge clk);
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > 64'(WATCHDOG)) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    result_t r;
    int count_base;
    er_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check(rec_free == 5'(BUF_RECORDS) && rec_inflight == 0 && !rec_busy && rec_ring_wr == 0,
          "reset state");

    // every tile at half write bandwidth with slow responses
    configure_ring(64);
    consume = 1'b1;
    p_awready = 50;
    p_wready = 50;
    b_delay_min = 4;
    b_delay_max = 40;
    every_tile_frames(4, 4);
    wait_idle("every tile");
    check_counts("every tile");
    check(exp_overflow == 0 && exp_made == 4 * 33, "every tile: no overflow expected");

    // record selection by mode and flags
    p_awready = 100;
    p_wready = 100;
    b_delay_min = 0;
    b_delay_max = 3;
    mode_mix(200);
    wait_idle("mode mix");
    check_counts("mode mix");

    // ring filled to overflow, then consumed
    consume = 1'b0;
    configure_ring(5);
    count_base = exp_overflow;
    spaced_frames(10, 200);
    wait_idle("ring overflow");
    check(exp_overflow - count_base == 6, "ring overflow: six dropped by the model");
    check_counts("ring overflow");
    @(negedge clk);
    ring_rd = rec_ring_wr;
    spaced_frames(3, 200);
    wait_idle("ring consumed");
    check(exp_overflow - count_base == 6, "ring consumed: no new drops");
    check_counts("ring consumed");

    // RING_RD written at the edge that ends the cycle of a record: the old
    // value is used, and a record one cycle later sees the new one
    ring_rd = 16'((model_wr + 2) % 5);  // leaves one free slot
    spaced_frames(1, 200);
    wait_idle("rd race fill");
    r = random_result(ER_FRAME, RMODE_FRAME, 8'h00);
    er_valid = 1'b1;
    er_kind = ER_FRAME;
    er_data = pack_result(r);
    exp_made++;
    exp_overflow++;
    @(negedge clk);
    ring_rd = 16'(model_wr);
    r = random_result(ER_FRAME, RMODE_FRAME, 8'h00);
    er_data = pack_result(r);
    exp_made++;
    accepted_total++;
    expect_q.push_back(r);
    @(negedge clk);
    er_valid = 1'b0;
    wait_idle("rd race");
    check_counts("rd race");

    // buffer full with the bus stalled
    configure_ring(200);
    stall = 1'b1;
    count_base = exp_overflow;
    for (int t = 0; t < 12; t++) begin
      r = random_result(ER_TILE, RMODE_TILE, 8'h00);
      send_result(r);
      repeat (15) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    check(rec_free == 0 && rec_inflight == 5'(BUF_RECORDS), $sformatf(
          "buffer full: free %0d inflight %0d", rec_free, rec_inflight));
    check(exp_overflow - count_base == 3, "buffer full: three dropped by the model");
    stall = 1'b0;
    wait_idle("buffer full");
    check_counts("buffer full");

    // write errors: the failed slot is reused and the ring has no gap
    configure_ring(8);
    burst_index = 0;
    fail_bursts = '{1, 4};
    b_delay_min = 2;
    b_delay_max = 20;
    count_base  = exp_written;
    for (int i = 0; i < 8; i++) begin
      r = random_result(ER_FRAME, RMODE_FRAME, 8'h00);
      send_result(r);
      repeat (300) @(negedge clk);
    end
    wait_idle("write error");
    check_counts("write error");
    check(exp_written - count_base == 6, "write error: six written");
    fail_bursts = {};

    // ring contents after the error test: slots 0 to 5 hold the six records
    // written with OKAY in order, and the failed writes left no gap
    for (int s = 0; s < 6; s++) begin
      automatic bit same = slot_image.exists(s);
      automatic image_t want = same ? slot_image[s] : '0;
      for (int b = 0; b < 16 && same; b++) begin
        automatic logic [31:0] addr = RING_BASE + 32'(256 * s + 16 * b);
        same = mem.exists(addr) && mem[addr] === want[128*b+:128];
      end
      check(same, $sformatf("write error: ring slot %0d holds its record", s));
    end
    check(!mem.exists(RING_BASE + 32'(256 * 6)) && !mem.exists(RING_BASE + 32'(256 * 7)),
          "write error: slots 6 and 7 never written");

    // A record made in the cycle after a ring configuration write sees both
    // pointers at 0. The register block clears RING_RD at the write edge and
    // pulses the configuration in the next cycle, with the new size. The old
    // write pointer, 7, is one below the new size, so the old pointer pair
    // would read as a full ring.
    configure_ring(16);
    consume = 1'b1;
    spaced_frames(7, 100);
    wait_idle("configuration race fill");
    consume = 1'b0;
    ring_rd = rec_ring_wr;
    check(rec_ring_wr == 16'd7, "configuration race: RING_WR 7 before the write");
    @(negedge clk);
    ring_size   = 16'd8;
    ring_rd     = 16'd0;
    ring_cfg_wr = 1'b1;
    model_wr    = 0;
    mem.delete();
    slot_image.delete();
    count_base  = exp_overflow;
    r = random_result(ER_FRAME, RMODE_FRAME, 8'h00);
    send_result(r);
    ring_cfg_wr = 1'b0;
    wait_idle("configuration race");
    check(exp_overflow == count_base, "configuration race: the model drops nothing");
    check_counts("configuration race");

    // a ring configuration write clears the write pointer
    configure_ring(8);
    repeat (2) @(negedge clk);
    check(rec_ring_wr == 16'd0, "ring configuration clears RING_WR");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "recorder test failed");
    $finish;
  end

endmodule
