module tb_log2;

  `include "hbd_arith.vh"

  localparam int INSTANCES = 3;
  localparam int IN_WIDTHS[INSTANCES] = '{36, 34, 24};
  localparam int INT_W = 6;
  localparam int FRAC_W = 34;
  localparam int SEGMENTS = 1 << LOG2_SEG_W;
  localparam int RANDOM_OPS = 150000;
  localparam longint RESET_CYCLE = 150000;
  localparam longint WATCHDOG_CYCLES = 2000000;

  import "DPI-C" function longint unsigned log2_rand64();
  import "DPI-C" function void log2_check(
    input int inst,
    input longint unsigned x,
    input longint unsigned y,
    input int frac_w
  );
  import "DPI-C" function void log2_format(
    input int mant_f,
    input int seg_w,
    input int sq_w,
    input int sum_f,
    input int c1_f,
    input int c2_f,
    input int frac_w
  );
  import "DPI-C" function void log2_table(
    input int index,
    input longint unsigned c0,
    input longint unsigned c1,
    input longint unsigned c2
  );
  import "DPI-C" function void tb_pass();
  import "DPI-C" function void tb_fail(input string what);
  import "DPI-C" function void tb_add_failures(input int count);
  import "DPI-C" function void tb_finish();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  bit [INSTANCES-1:0] inst_done = '0;
  bit shifters_done = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // TABLE FOR THE C MODEL
  logic [LOG2_SEG_W-1:0] table_index;
  logic [LOG2_ROM_W-1:0] table_word;

  hbd_log2_rom u_table (
      .in_index(table_index),
      .out_word(table_word)
  );

  bit table_done = 1'b0;

  initial begin
    log2_format(LOG2_MANT_F, LOG2_SEG_W, LOG2_SQ_W, LOG2_SUM_F, LOG2_C1_F, LOG2_C2_F, FRAC_W);
    for (int i = 0; i < SEGMENTS; i++) begin
      table_index = LOG2_SEG_W'(i);
      #1;
      log2_table(i, 64'(table_word[LOG2_C0_LSB+:LOG2_C0_W]), 64'(table_word[LOG2_C1_LSB+:LOG2_C1_W]),
                 64'(table_word[LOG2_C2_LSB+:LOG2_C2_W]));
    end
    table_done = 1'b1;
  end

  // RESET
  // A second reset pulse lands in the middle of the random traffic, so the
  // operations in flight must vanish without a stray out_valid.
  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle == RESET_CYCLE);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  generate
    for (genvar g = 0; g < INSTANCES; g++) begin : g_inst
      localparam int IN_W = IN_WIDTHS[g];
      localparam longint unsigned X_MAX = (64'd1 << IN_W) - 1;

      typedef struct {
        longint unsigned x;
        longint unsigned cycle;
      } op_t;

      logic in_valid = 1'b0;
      logic [IN_W-1:0] in_x;
      logic out_valid;
      logic [INT_W+FRAC_W-1:0] out_y;
      op_t pending[$];

      hbd_log2 #(
          .IN_W  (IN_W),
          .INT_W (INT_W),
          .FRAC_W(FRAC_W)
      ) dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_x     (in_x),
          .out_valid(out_valid),
          .out_y    (out_y)
      );

      task automatic issue(input longint unsigned x);
        @(negedge clk);
        in_valid = 1'b1;
        in_x = IN_W'(x);
      endtask

      // idle cycles carry a random input, zero included
      task automatic idle();
        @(negedge clk);
        in_valid = 1'b0;
        in_x = (log2_rand64() % 4 == 0) ? '0 : IN_W'(log2_rand64());
      endtask

      // STIMULUS
      initial begin
        longint unsigned x;
        longint unsigned width;
        wait (rst_n === 1'b1 && table_done);

        // every input up to the first exponent with two words a segment
        for (int k = 1; k < 2 * SEGMENTS; k++) issue(64'(k));

        // every segment at every exponent: both ends, the middle and a
        // random point
        for (int e = LOG2_SEG_W + 1; e < IN_W; e++) begin
          width = 64'd1 << (e - LOG2_SEG_W);
          for (int s = 0; s < SEGMENTS; s++) begin
            x = (64'd1 << e) + longint'(s) * width;
            issue(x);
            issue(x + width - 1);
            issue(x + width / 2);
            issue(x + log2_rand64() % width);
          end
        end

        // powers of two, their neighbours and the top of the range
        for (int k = 0; k < IN_W; k++) begin
          issue(64'd1 << k);
          issue((64'd1 << (k + 1)) - 1);
          issue((64'd1 << k) + 1);
        end
        for (int k = 1; k <= 4096; k++) issue(X_MAX + 1 - longint'(k));

        // random, uniform and spread over bit lengths, with gaps
        for (int n = 0; n < RANDOM_OPS; n++) begin
          if (log2_rand64() % 4 == 0) idle();
          if (n % 2 == 0) begin
            x = log2_rand64() & X_MAX;
          end else begin
            x = log2_rand64() & ((64'd1 << (log2_rand64() % 64'(IN_W) + 1)) - 1);
          end
          issue(x == 0 ? 64'd1 : x);
        end
        repeat (LOG2_LAT + 2) idle();
        @(posedge clk);
        if (pending.size() != 0) tb_fail($sformatf("instance %0d: results missing", g));
        tb_add_failures(int'(dut.u_hbd_log2_checker.failures));
        inst_done[g] = 1'b1;
      end

      // MONITOR
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending.delete();
        end else begin
          if (in_valid) begin
            pending.push_back('{x: 64'(in_x), cycle: cycle});
          end
          if (out_valid) begin
            if (pending.size() == 0) begin
              tb_fail($sformatf("instance %0d: out_valid with nothing in flight", g));
            end else begin
              automatic op_t op = pending.pop_front();
              if (cycle - op.cycle != longint'(LOG2_LAT)) begin
                tb_fail($sformatf("instance %0d: latency %0d", g, cycle - op.cycle));
              end
              log2_check(g, op.x, 64'(out_y), FRAC_W);
            end
          end
        end
      end
    end
  endgenerate

  // LEADING-ZERO COUNT AND SHIFT
  // The combinational helpers are checked on their own against a loop
  // count and the shift operator, at a padded and an exact width, and at an
  // odd width with a count wider than needed, where shifts reach past W.
  localparam int SHIFT_WIDTHS[3] = '{36, 32, 17};
  localparam int SHIFT_COUNT_WIDTHS[3] = '{6, 5, 6};

  generate
    for (genvar g = 0; g < 3; g++) begin : g_shifter
      localparam int W = SHIFT_WIDTHS[g];
      localparam int CW = SHIFT_COUNT_WIDTHS[g];

      logic [W-1:0] lzc_x;
      logic [CW-1:0] lzc_count;
      logic lzc_zero;
      logic [W-1:0] norm_x;
      logic [CW-1:0] norm_shift;
      logic [W-1:0] norm_out;

      hbd_lzc #(
          .W (W),
          .CW(CW)
      ) u_lzc (
          .in_x     (lzc_x),
          .out_count(lzc_count),
          .out_zero (lzc_zero)
      );

      hbd_norm #(
          .W (W),
          .CW(CW)
      ) u_norm (
          .in_x    (norm_x),
          .in_shift(norm_shift),
          .out_x   (norm_out)
      );

      function automatic int leading_zeros(input logic [W-1:0] x);
        for (int i = W - 1; i >= 0; i--) begin
          if (x[i]) return W - 1 - i;
        end
        return W;
      endfunction

      task automatic check_lzc(input logic [W-1:0] x);
        int expect_count;
        lzc_x = x;
        #1;
        expect_count = leading_zeros(x);
        if (lzc_zero !== (x == '0) || (x != '0 && int'(lzc_count) != expect_count)) begin
          tb_fail($sformatf("hbd_lzc W=%0d x=%0h count=%0d zero=%0b", W, x, lzc_count, lzc_zero));
        end else begin
          tb_pass();
        end
      endtask

      task automatic check_norm(input logic [W-1:0] x, input int shift);
        logic [W-1:0] expect_x;
        norm_x = x;
        norm_shift = CW'(shift);
        #1;
        expect_x = x << shift;
        if (norm_out !== expect_x) begin
          tb_fail($sformatf("hbd_norm W=%0d x=%0h shift=%0d out=%0h", W, x, shift, norm_out));
        end else begin
          tb_pass();
        end
      endtask

      initial begin
        check_lzc('0);
        for (int k = 0; k < W; k++) begin
          check_lzc(W'(1) << k);
          check_lzc((W'(1) << k) | W'(log2_rand64()) >> (W - k));
          check_lzc(~(W'(0)) >> (W - 1 - k));
        end
        for (int n = 0; n < 2000; n++) begin
          check_lzc(W'(log2_rand64()) >> (log2_rand64() % 64'(W)));
          check_norm(W'(log2_rand64()), int'(log2_rand64() % (1 << CW)));
        end
        for (int s = 0; s < (1 << CW); s++) check_norm(~(W'(0)), s);
      end
    end
  endgenerate

  // END OF TEST
  initial begin
    wait (&inst_done);
    tb_finish();
  end

  // cycle watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    tb_fail("watchdog");
    tb_finish();
  end

endmodule
