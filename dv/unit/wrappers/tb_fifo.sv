module fifo_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter logic [63:0] SEED = 64'h1,
    parameter bit EXPECT_RAM = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] phase,
    output int passed,
    output int failed
);

  localparam int CW = $clog2(DEPTH + 1);

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [   CW-1:0] count;

  hbd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic [63:0] rng_state = SEED;
  logic [WIDTH-1:0] model[$];
  int full_seen = 0;
  int empty_seen = 0;
  int push_on_full = 0;
  int push_and_pop = 0;
  int pops = 0;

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

  function automatic bit chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL fifo %0dx%0d %s at %0t", WIDTH, DEPTH, what, $time);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    #1;
    check(u_dut.USE_RAM == EXPECT_RAM, $sformatf("storage kind %0d", u_dut.USE_RAM));
  end

  // Scenario coverage: full, empty and a push offered while full. A FIFO
  // deeper than one word must also have pushed and popped in one cycle,
  // which a one-word FIFO cannot do.
  task automatic check_coverage();
    check(full_seen > 0 && empty_seen > 0 && push_on_full > 0 && (push_and_pop > 0 || DEPTH == 1),
          $sformatf(
          "coverage: full %0d empty %0d push on full %0d push and pop %0d",
          full_seen,
          empty_seen,
          push_on_full,
          push_and_pop
          ));
    $display("fifo %0dx%0d: %0d pops, full %0d, empty %0d, push on full %0d, push and pop %0d",
             WIDTH, DEPTH, pops, full_seen, empty_seen, push_on_full, push_and_pop);
  endtask

  always @(posedge clk or negedge rst_n) begin
    int in_percent;
    int out_percent;
    if (!rst_n) begin
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      // Outputs against the model, sampled before this edge
      check(int'(count) == model.size(), $sformatf("count %0d model %0d", count, model.size()));
      check(in_ready == (model.size() < DEPTH), "in_ready");
      check(out_valid == (model.size() > 0), "out_valid");
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], "out_data");
      end

      if (model.size() == DEPTH) full_seen++;
      if (model.size() == 0) empty_seen++;
      if (in_valid && !in_ready) push_on_full++;
      if (in_valid && in_ready && out_valid && out_ready) push_and_pop++;

      // Model update for this edge
      if (out_valid && out_ready && model.size() > 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) model.push_back(in_data);

      // Next inputs, in fill, drain, balanced and full-rate phases
      case (phase)
        2'd0: begin
          in_percent  = 90;
          out_percent = 20;
        end
        2'd1: begin
          in_percent  = 20;
          out_percent = 90;
        end
        2'd2: begin
          in_percent  = 50;
          out_percent = 50;
        end
        default: begin
          in_percent  = 100;
          out_percent = 100;
        end
      endcase
      in_valid  <= chance(in_percent);
      in_data   <= rand_word();
      out_ready <= chance(out_percent);
    end
  end

endmodule

module tb_fifo;

  localparam int CASES = 8;
  localparam int PHASE_CYCLES = 400;
  localparam int ROUNDS = 12;
  localparam int MAX_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [1:0] phase = 2'd0;
  int passed[CASES];
  int failed[CASES];
  int cycles = 0;

  always #5 clk = ~clk;

  // Flop storage: small, odd depth, depth 1 and exactly 4,096 bits. RAM
  // storage: just over 4,096 bits, a 768-bit vector queue, a deep one, and a
  // two-word one that lives in its output buffer.
  fifo_case #(
      .WIDTH(32),
      .DEPTH(4),
      .SEED (64'h0123_4567_89AB_CDEF)
  ) u_case0 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[0]),
      .failed(failed[0])
  );
  fifo_case #(
      .WIDTH(16),
      .DEPTH(5),
      .SEED (64'h1111_2222_3333_4444)
  ) u_case1 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[1]),
      .failed(failed[1])
  );
  fifo_case #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (64'h5555_6666_7777_8888)
  ) u_case2 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[2]),
      .failed(failed[2])
  );
  fifo_case #(
      .WIDTH(64),
      .DEPTH(64),
      .SEED (64'h9999_AAAA_BBBB_CCCC)
  ) u_case3 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[3]),
      .failed(failed[3])
  );
  fifo_case #(
      .WIDTH(41),
      .DEPTH(100),
      .SEED(64'hDDDD_EEEE_FFFF_0001),
      .EXPECT_RAM(1'b1)
  ) u_case4 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[4]),
      .failed(failed[4])
  );
  fifo_case #(
      .WIDTH(768),
      .DEPTH(10),
      .SEED(64'h0F0F_1E1E_2D2D_3C3C),
      .EXPECT_RAM(1'b1)
  ) u_case5 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[5]),
      .failed(failed[5])
  );
  fifo_case #(
      .WIDTH(130),
      .DEPTH(64),
      .SEED(64'h4B4B_5A5A_6969_7878),
      .EXPECT_RAM(1'b1)
  ) u_case6 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[6]),
      .failed(failed[6])
  );
  fifo_case #(
      .WIDTH(2049),
      .DEPTH(2),
      .SEED(64'h8787_9696_A5A5_B4B4),
      .EXPECT_RAM(1'b1)
  ) u_case7 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .passed(passed[7]),
      .failed(failed[7])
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

  initial begin
    // Reset with a falling edge so that the asynchronous reset takes effect
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      for (int p = 0; p < 4; p++) begin
        phase = p[1:0];
        repeat (PHASE_CYCLES) @(posedge clk);
      end

      // Reset in the middle of traffic, away from the clock edge
      if (round % 3 == 1) begin
        #3 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #4 rst_n = 1'b1;
      end
    end

    u_case0.check_coverage();
    u_case1.check_coverage();
    u_case2.check_coverage();
    u_case3.check_coverage();
    u_case4.check_coverage();
    u_case5.check_coverage();
    u_case6.check_coverage();
    u_case7.check_coverage();
    finish_test();
  end

endmodule
