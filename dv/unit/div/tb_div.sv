module tb_div;

  `include "hbd_arith.vh"

  localparam int INSTANCES = 4;
  localparam int NUM_WIDTHS[INSTANCES] = '{88, 94, 96, 62};
  localparam int DEN_WIDTHS[INSTANCES] = '{87, 93, 95, 61};
  localparam int RANDOM_OPS = 210000;
  localparam int BURST_OPS = 50000;
  localparam longint RESET_CYCLE = 100000;
  localparam longint WATCHDOG_CYCLES = 1000000;

  import "DPI-C" function int div_directed_build(
    input int inst,
    input int num_w,
    input int den_w
  );
  import "DPI-C" function void div_directed(
    input int inst,
    input int k,
    output bit [127:0] num,
    output bit [127:0] den,
    output int shift
  );
  import "DPI-C" function void div_random(
    input int inst,
    output bit [127:0] num,
    output bit [127:0] den,
    output int shift
  );
  import "DPI-C" function int div_rand_below(input int n);
  import "DPI-C" function void div_check(
    input int inst,
    input bit [127:0] num,
    input bit [127:0] den,
    input int shift,
    input int q,
    input int sat
  );
  import "DPI-C" function void tb_fail(input string what);
  import "DPI-C" function void tb_add_failures(input int count);
  import "DPI-C" function void tb_finish();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  bit [INSTANCES-1:0] inst_done = '0;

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

  generate
    for (genvar g = 0; g < INSTANCES; g++) begin : g_inst
      localparam int NUM_W = NUM_WIDTHS[g];
      localparam int DEN_W = DEN_WIDTHS[g];

      typedef struct {
        bit [127:0] num;
        bit [127:0] den;
        int shift;
        longint unsigned cycle;
      } op_t;

      logic in_valid = 1'b0;
      logic signed [NUM_W-1:0] in_num;
      logic [DEN_W-1:0] in_den;
      logic [4:0] in_shift;
      logic out_valid;
      logic signed [23:0] out_q;
      logic out_sat;
      op_t pending[$];

      hbd_div #(
          .NUM_W(NUM_W),
          .DEN_W(DEN_W),
          .SH_W (5),
          .Q_W  (24)
      ) dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_num   (in_num),
          .in_den   (in_den),
          .in_shift (in_shift),
          .out_valid(out_valid),
          .out_q    (out_q),
          .out_sat  (out_sat)
      );

      task automatic issue(input bit [127:0] num, input bit [127:0] den, input int shift);
        @(negedge clk);
        in_valid = 1'b1;
        in_num   = NUM_W'(num);
        in_den   = DEN_W'(den);
        in_shift = 5'(shift);
      endtask

      // Idle cycles carry a random divisor, zero included, because the
      // divisor only has to be non-zero with in_valid.
      task automatic idle();
        bit [127:0] num;
        bit [127:0] den;
        int shift;
        div_random(g, num, den, shift);
        @(negedge clk);
        in_valid = 1'b0;
        in_num   = NUM_W'(num);
        in_den   = (div_rand_below(4) == 0) ? '0 : DEN_W'(den);
        in_shift = 5'(shift);
      endtask

      // STIMULUS
      initial begin
        int directed_n;
        bit [127:0] num;
        bit [127:0] den;
        int shift;

        directed_n = div_directed_build(g, NUM_W, DEN_W);
        wait (rst_n === 1'b1);
        for (int k = 0; k < directed_n; k++) begin
          div_directed(g, k, num, den, shift);
          issue(num, den, shift);
        end
        for (int n = 0; n < RANDOM_OPS; n++) begin
          if (n >= BURST_OPS) begin
            automatic int gaps = div_rand_below(8);
            if (gaps > 3) gaps = 0;
            repeat (gaps) idle();
          end
          div_random(g, num, den, shift);
          issue(num, den, shift);
        end
        repeat (DIV_LAT + 2) idle();
        @(posedge clk);
        if (pending.size() != 0) tb_fail($sformatf("instance %0d: results missing", g));
        tb_add_failures(int'(dut.u_hbd_div_checker.failures));
        inst_done[g] = 1'b1;
      end

      // MONITOR
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending.delete();
        end else begin
          if (in_valid) begin
            pending.push_back('{num: 128'(in_num), den: 128'(in_den), shift: int'(in_shift),
                              cycle: cycle});
          end
          if (out_valid) begin
            if (pending.size() == 0) begin
              tb_fail($sformatf("instance %0d: out_valid with nothing in flight", g));
            end else begin
              automatic op_t op = pending.pop_front();
              if (cycle - op.cycle != longint'(DIV_LAT)) begin
                tb_fail($sformatf("instance %0d: latency %0d", g, cycle - op.cycle));
              end
              div_check(g, op.num, op.den, op.shift, int'(out_q), int'(out_sat));
            end
          end
        end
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
