module tb_mul_wide;

  `include "hbd_arith.vh"

  localparam int SHAPES = 8;
  localparam int A_WIDTHS[SHAPES] = '{43, 34, 43, 36, 46, 64, 24, 30};
  localparam int B_WIDTHS[SHAPES] = '{52, 52, 43, 56, 36, 64, 36, 30};
  localparam int RANDOM_OPS = 40000;
  localparam longint RESET_CYCLE = 30000;

  import "DPI-C" function longint unsigned mul_rand64();
  import "DPI-C" function void mul_check(
    input int shape,
    input int a_w,
    input int b_w,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned p_lo,
    input longint unsigned p_hi
  );
  import "DPI-C" function void tb_fail(input string what);
  import "DPI-C" function void tb_finish();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  bit [SHAPES-1:0] shape_done = '0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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

  // random operand of a given width with a mix of shapes
  function automatic longint unsigned draw(input int width);
    longint unsigned value;
    longint unsigned mask;
    int kind;
    int len;
    kind  = int'(mul_rand64() % 4);
    value = mul_rand64();
    case (kind)
      0, 1: ;
      2: begin
        len   = int'(mul_rand64() % longint'(width)) + 1;
        value = (len >= 64) ? value : (value & ((64'd1 << len) - 1));
      end
      default: begin
        for (int limb = 0; limb < 4; limb++) begin
          case (mul_rand64() % 3)
            0: value[limb*16+:16] = 16'h0000;
            1: value[limb*16+:16] = 16'hffff;
            default: ;
          endcase
        end
      end
    endcase
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    return value & mask;
  endfunction

  generate
    for (genvar g = 0; g < SHAPES; g++) begin : g_shape
      localparam int A_W = A_WIDTHS[g];
      localparam int B_W = B_WIDTHS[g];
      localparam longint unsigned A_MAX = (A_W >= 64) ? '1 : ((64'd1 << A_W) - 1);
      localparam longint unsigned B_MAX = (B_W >= 64) ? '1 : ((64'd1 << B_W) - 1);

      typedef struct {
        longint unsigned a;
        longint unsigned b;
        longint unsigned cycle;
      } op_t;

      logic in_valid = 1'b0;
      logic [A_W-1:0] in_a;
      logic [B_W-1:0] in_b;
      logic out_valid;
      logic [A_W+B_W-1:0] out_p;
      logic [127:0] out_wide;
      op_t pending[$];

      hbd_mul_wide #(
          .A_W(A_W),
          .B_W(B_W)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(in_valid),
          .in_a(in_a),
          .in_b(in_b),
          .out_valid(out_valid),
          .out_p(out_p)
      );

      task automatic issue(input longint unsigned a, input longint unsigned b);
        @(negedge clk);
        in_valid = 1'b1;
        in_a = A_W'(a & A_MAX);
        in_b = B_W'(b & B_MAX);
      endtask

      task automatic idle();
        @(negedge clk);
        in_valid = 1'b0;
        in_a = A_W'(mul_rand64());
        in_b = B_W'(mul_rand64());
      endtask

      // STIMULUS
      initial begin
        wait (rst_n === 1'b1);

        // zeros, all-ones and units
        issue(0, 0);
        issue(0, B_MAX);
        issue(A_MAX, 0);
        issue(A_MAX, B_MAX);
        issue(1, 1);
        issue(1, B_MAX);
        issue(A_MAX, 1);
        issue(64'h5555_5555_5555_5555, 64'haaaa_aaaa_aaaa_aaaa);
        issue(64'haaaa_aaaa_aaaa_aaaa, 64'h5555_5555_5555_5555);

        // powers of two and their neighbours
        for (int k = 0; k < A_W; k++) begin
          issue(64'd1 << k, 64'd1 << (k % B_W));
          issue(64'd1 << k, B_MAX);
          issue((64'd1 << k) - 1, B_MAX);
        end
        for (int k = 0; k < B_W; k++) begin
          issue(A_MAX, 64'd1 << k);
          issue(A_MAX, (64'd1 << k) - 1);
          issue((64'd1 << (k % A_W)) + 1, (64'd1 << k) + 1);
        end

        // random, back to back and then with random gaps
        for (int n = 0; n < RANDOM_OPS; n++) begin
          if (n >= RANDOM_OPS / 4 && mul_rand64() % 2 == 0) idle();
          issue(draw(A_W), draw(B_W));
        end
        repeat (MUL_LAT + 2) idle();
        @(posedge clk);
        if (pending.size() != 0) tb_fail($sformatf("shape %0d: results missing", g));
        shape_done[g] = 1'b1;
      end

      // MONITOR
      assign out_wide = 128'(out_p);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending.delete();
        end else begin
          if (in_valid) begin
            pending.push_back('{a: 64'(in_a), b: 64'(in_b), cycle: cycle});
          end
          if (out_valid) begin
            if (pending.size() == 0) begin
              tb_fail($sformatf("shape %0d: out_valid with nothing in flight", g));
            end else begin
              automatic op_t op = pending.pop_front();
              if (cycle - op.cycle != longint'(MUL_LAT)) begin
                tb_fail($sformatf("shape %0d: latency %0d", g, cycle - op.cycle));
              end
              mul_check(g, A_W, B_W, op.a, op.b, out_wide[63:0], out_wide[127:64]);
            end
          end
        end
      end

    end
  endgenerate

  // END OF TEST
  initial begin
    wait (&shape_done);
    tb_finish();
  end

  // cycle watchdog
  initial begin
    wait (cycle == 400000);
    tb_fail("watchdog");
    tb_finish();
  end

endmodule
