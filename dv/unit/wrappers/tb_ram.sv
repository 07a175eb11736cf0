module ram_case #(
    parameter int WORDS = 256,
    parameter int WIDTH = 39,
    parameter int MACRO_SMALL = 0,
    parameter logic [63:0] SEED = 64'h1,
    // Expected macro tiling: words and bits of the macro, rows and columns
    parameter int SP_SHAPE[4] = '{0, 0, 0, 0},
    parameter int RF_SHAPE[4] = '{0, 0, 0, 0}
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int AW = $clog2(WORDS);
  localparam int RANDOM_CYCLES = 6000;

  // SINGLE PORT
  logic             sp_en;
  logic             sp_we;
  logic [   AW-1:0] sp_addr;
  logic [WIDTH-1:0] sp_wdata;
  logic [WIDTH-1:0] sp_rdata;

  hbd_ram_sp #(
      .WORDS      (WORDS),
      .WIDTH      (WIDTH),
      .MACRO_SMALL(MACRO_SMALL)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // ONE WRITE ONE READ
  logic             rf_we;
  logic [   AW-1:0] rf_waddr;
  logic [WIDTH-1:0] rf_wdata;
  logic             rf_re;
  logic [   AW-1:0] rf_raddr;
  logic [WIDTH-1:0] rf_rdata;

  hbd_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_rf (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  logic [WIDTH-1:0] sp_ref[WORDS];
  logic [WIDTH-1:0] rf_ref[WORDS];
  logic [WIDTH-1:0] sp_expect;
  logic [WIDTH-1:0] rf_expect;
  bit sp_expect_valid = 1'b0;
  bit rf_expect_valid = 1'b0;
  logic [63:0] rng_state = SEED;
  int sp_reads = 0;
  int rf_reads = 0;
  int rf_collisions = 0;
  int rf_after_write = 0;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH+31:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = rand32();
    return word[WIDTH-1:0];
  endfunction

  // Half of the addresses come from a window of 4, to make collisions and
  // reads of fresh writes common.
  function automatic logic [AW-1:0] rand_addr(logic [AW-1:0] base);
    int offset;
    if (rand32() [0]) begin
      offset = int'(rand32() % 4);
      return AW'((int'(base) + offset) % WORDS);
    end
    return AW'(rand32() % WORDS);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL ram %0dx%0d %s at %0t", WORDS, WIDTH, what, $time);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    rf_we = 1'b0;
    rf_re = 1'b0;
    sp_addr = '0;
    rf_waddr = '0;
    rf_raddr = '0;
    sp_wdata = '0;
    rf_wdata = '0;
  end

  // MACRO TILING
`ifdef HBD_ASAP7
  if (SP_SHAPE[0] != 0) begin : g_sp_tiling
    initial begin
      #1;
      check(u_sp.USE_MACRO, "sp macro use");
      check(
          u_sp.g_macro.MACRO_WORDS == SP_SHAPE[0] && u_sp.g_macro.MACRO_BITS == SP_SHAPE[1] &&
            u_sp.g_macro.ROWS == SP_SHAPE[2] && u_sp.g_macro.COLS == SP_SHAPE[3],
          $sformatf(
          "sp tiling %0dx%0d, %0d x %0d",
          u_sp.g_macro.MACRO_WORDS,
          u_sp.g_macro.MACRO_BITS,
          u_sp.g_macro.ROWS,
          u_sp.g_macro.COLS
          ));
      $display("sp   %0dx%0d on %0dx%0d macros, %0d rows x %0d columns", WORDS, WIDTH,
               u_sp.g_macro.MACRO_WORDS, u_sp.g_macro.MACRO_BITS, u_sp.g_macro.ROWS,
               u_sp.g_macro.COLS);
    end
  end else begin : g_sp_flops
    initial begin
      #1;
      check(!u_sp.USE_MACRO, "sp in flops");
      $display("sp   %0dx%0d in flops", WORDS, WIDTH);
    end
  end

  if (RF_SHAPE[0] != 0) begin : g_rf_tiling
    initial begin
      #1;
      check(u_rf.USE_MACRO, "1r1w macro use");
      check(
          u_rf.g_macro.MACRO_WORDS == RF_SHAPE[0] && u_rf.g_macro.MACRO_BITS == RF_SHAPE[1] &&
            u_rf.g_macro.ROWS == RF_SHAPE[2] && u_rf.g_macro.COLS == RF_SHAPE[3],
          $sformatf(
          "1r1w tiling %0dx%0d, %0d x %0d",
          u_rf.g_macro.MACRO_WORDS,
          u_rf.g_macro.MACRO_BITS,
          u_rf.g_macro.ROWS,
          u_rf.g_macro.COLS
          ));
      $display("1r1w %0dx%0d on %0dx%0d macros, %0d rows x %0d columns", WORDS, WIDTH,
               u_rf.g_macro.MACRO_WORDS, u_rf.g_macro.MACRO_BITS, u_rf.g_macro.ROWS,
               u_rf.g_macro.COLS);
    end
  end else begin : g_rf_flops
    initial begin
      #1;
      check(!u_rf.USE_MACRO, "1r1w in flops");
      $display("1r1w %0dx%0d in flops", WORDS, WIDTH);
    end
  end
`else
  initial begin
    #1;
    check(!u_sp.USE_MACRO && !u_rf.USE_MACRO, "behavioral build in flops");
  end
`endif

  // Drives one cycle of traffic. The model takes the cycle's read before its
  // write, which gives the old data on a 1R1W collision.
  task automatic cycle(bit sp_do, bit sp_write, logic [AW-1:0] sp_a, bit rf_write,
                       logic [AW-1:0] rf_wa, bit rf_read, logic [AW-1:0] rf_ra);
    logic [WIDTH-1:0] sp_d = rand_word();
    logic [WIDTH-1:0] rf_d = rand_word();

    sp_en    <= sp_do;
    sp_we    <= sp_write;
    sp_addr  <= sp_a;
    sp_wdata <= sp_d;
    rf_we    <= rf_write;
    rf_waddr <= rf_wa;
    rf_wdata <= rf_d;
    rf_re    <= rf_read;
    rf_raddr <= rf_ra;
    @(posedge clk);

    if (sp_do && !sp_write) begin
      sp_expect = sp_ref[sp_a];
      sp_expect_valid = 1'b1;
      sp_reads++;
    end
    if (sp_do && sp_write) sp_ref[sp_a] = sp_d;

    if (rf_read) begin
      rf_expect = rf_ref[rf_ra];
      rf_expect_valid = 1'b1;
      rf_reads++;
      if (rf_write && rf_wa == rf_ra) rf_collisions++;
    end
    if (rf_write) rf_ref[rf_wa] = rf_d;

    // rdata is checked every cycle, so holding across idle and write cycles
    // is checked too
    #1;
    if (sp_expect_valid) check(sp_rdata == sp_expect, "sp rdata");
    if (rf_expect_valid) check(rf_rdata == rf_expect, "1r1w rdata");
  endtask

  logic [AW-1:0] last_waddr;
  logic [AW-1:0] sp_a;
  logic [AW-1:0] rf_wa;
  logic [AW-1:0] rf_ra;
  bit rf_write;
  bit rf_read;

  always @(posedge start) begin
    // Fill every word so that every read has a defined answer
    for (int a = 0; a < WORDS; a++) begin
      cycle(1'b1, 1'b1, AW'(a), 1'b1, AW'(a), 1'b0, '0);
    end

    // Random traffic, with a read of the word written last cycle a quarter of the time
    last_waddr = '0;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      sp_a = rand_addr(last_waddr);
      rf_wa = rand_addr(last_waddr);
      rf_ra = (rand32() % 4 == 0) ? last_waddr : rand_addr(rf_wa);
      rf_write = (rand32() % 100) < 50;
      rf_read = (rand32() % 100) < 60;
      if (rf_read && rf_ra == last_waddr) rf_after_write++;
      cycle((rand32() % 100) < 70, (rand32() % 100) < 40, sp_a, rf_write, rf_wa, rf_read, rf_ra);
      if (rf_write) last_waddr = rf_wa;
    end

    // Idle cycles: rdata must hold
    repeat (5) cycle(1'b0, 1'b0, '0, 1'b0, '0, 1'b0, '0);

    check(sp_reads > 1000 && rf_reads > 1000 && rf_collisions > 50 && rf_after_write > 200,
          $sformatf(
          "traffic mix: sp reads %0d, 1r1w reads %0d, collisions %0d, after write %0d",
          sp_reads,
          rf_reads,
          rf_collisions,
          rf_after_write
          ));
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int CASES = 7;
  localparam int MAX_CYCLES = 100000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic done[CASES];
  int passed[CASES];
  int failed[CASES];
  int cycles = 0;

  always #5 clk = ~clk;

  // Expected tiling in the ASAP7 build, {macro words, macro bits, rows, columns},
  // with zero for flops. Single port first, then 1R1W.
  ram_case #(
      .WORDS(2048),
      .WIDTH(39),
      .SEED(64'h1234_5678_9ABC_DEF1),
      .SP_SHAPE('{2048, 39, 1, 1}),
      .RF_SHAPE('{128, 64, 16, 1})
  ) u_case0 (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  ram_case #(
      .WORDS(1024),
      .WIDTH(39),
      .SEED(64'h2345_6789_ABCD_EF12),
      .SP_SHAPE('{128, 64, 8, 1}),
      .RF_SHAPE('{128, 64, 8, 1})
  ) u_case1 (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  ram_case #(
      .WORDS(512),
      .WIDTH(39),
      .SEED(64'h3456_789A_BCDE_F123),
      .SP_SHAPE('{128, 64, 4, 1}),
      .RF_SHAPE('{128, 64, 4, 1})
  ) u_case2 (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  ram_case #(
      .WORDS(32),
      .WIDTH(39),
      .MACRO_SMALL(1),
      .SEED(64'h4567_89AB_CDEF_1234),
      .SP_SHAPE('{32, 46, 1, 1}),
      .RF_SHAPE('{0, 0, 0, 0})
  ) u_case3 (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  ram_case #(
      .WORDS(64),
      .WIDTH(39),
      .MACRO_SMALL(1),
      .SEED(64'h5678_9ABC_DEF1_2345),
      .SP_SHAPE('{64, 20, 1, 2}),
      .RF_SHAPE('{0, 0, 0, 0})
  ) u_case4 (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  ram_case #(
      .WORDS(144),
      .WIDTH(128),
      .SEED(64'h6789_ABCD_EF12_3456),
      .SP_SHAPE('{256, 128, 1, 1}),
      .RF_SHAPE('{128, 64, 2, 2})
  ) u_case5 (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  ram_case #(
      .WORDS(576),
      .WIDTH(180),
      .SEED(64'h789A_BCDE_F123_4567),
      .SP_SHAPE('{128, 64, 5, 3}),
      .RF_SHAPE('{128, 64, 5, 3})
  ) u_case6 (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );

  int total_passed;
  int total_failed;

  task automatic finish_test();
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < CASES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1);
    $finish;
  endtask

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      failed[0] = failed[0] + 1;
      finish_test();
    end
  end

  function automatic bit all_done();
    for (int i = 0; i < CASES; i++) begin
      if (!done[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    repeat (2) @(posedge clk);
    #2 start = 1'b1;
    while (!all_done()) @(posedge clk);
    finish_test();
  end

endmodule
