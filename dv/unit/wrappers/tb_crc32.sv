module tb_crc32;

  localparam int MAX_CYCLES = 200000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         in_init = 1'b0;
  logic         in_valid = 1'b0;
  logic [127:0] in_data = '0;
  logic [ 31:0] out_crc;

  hbd_crc32 u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_init (in_init),
      .in_valid(in_valid),
      .in_data (in_data),
      .out_crc (out_crc)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int cycles = 0;
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endtask

  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  endtask

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > MAX_CYCLES) begin
      failed++;
      $display("FAIL watchdog after %0d cycles", cycles);
      finish_test();
    end
  end

  // Drives idle cycles with garbage on in_data, which must be ignored.
  task automatic idle(int count);
    repeat (count) begin
      in_valid <= 1'b0;
      in_init  <= 1'b0;
      in_data  <= {rand32(), rand32(), rand32(), rand32()};
      @(posedge clk);
    end
  endtask

  initial begin
    string path;
    int fd;
    int messages;
    int beats;
    logic [127:0] word;
    logic [31:0] expected;
    logic [31:0] last_crc;
    bit init_with_beat;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL no +vectors= file given");
      failed++;
      finish_test();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      failed++;
      finish_test();
    end

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(out_crc == 32'h0, $sformatf("after reset %08h", out_crc));

    if ($fscanf(fd, "%d", messages) != 1) begin
      $display("FAIL vector file header");
      failed++;
      finish_test();
    end

    for (int m = 0; m < messages; m++) begin
      if ($fscanf(fd, "%d", beats) != 1) begin
        $display("FAIL vector file, message %0d", m);
        failed++;
        finish_test();
      end

      // Start: init alone, or init on the first beat
      init_with_beat = (beats > 0) && rand32() [0];
      if (!init_with_beat) begin
        in_init  <= 1'b1;
        in_valid <= 1'b0;
        @(posedge clk);
        idle(rand32() % 3);
        #1;
        check(out_crc == 32'h0, $sformatf("message %0d after init %08h", m, out_crc));
      end

      for (int b = 0; b < beats; b++) begin
        if ($fscanf(fd, "%h %h", word, expected) != 2) begin
          $display("FAIL vector file, message %0d beat %0d", m, b);
          failed++;
          finish_test();
        end
        in_init  <= (b == 0) && init_with_beat;
        in_valid <= 1'b1;
        in_data  <= word;
        @(posedge clk);
        in_valid <= 1'b0;
        in_init  <= 1'b0;
        #1;
        check(out_crc == expected, $sformatf(
              "message %0d beat %0d of %0d: crc %08h expected %08h", m, b, beats, out_crc, expected
              ));
        if (rand32() % 4 == 0) idle(1 + rand32() % 3);
      end

      // The result holds while nothing is accepted
      #1;
      last_crc = out_crc;
      idle(1 + rand32() % 4);
      #1;
      check(out_crc == last_crc, $sformatf("message %0d hold", m));
    end

    $fclose(fd);
    finish_test();
  end

endmodule
