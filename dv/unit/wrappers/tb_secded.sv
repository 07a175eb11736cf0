module tb_secded;

  localparam int DATA_W = 32;
  localparam int CHECK_W = 7;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int CLEAN_WORDS = 300;
  localparam int SINGLE_WORDS = 300;
  localparam int DOUBLE_WORDS = 12;

  // REFERENCE H MATRIX
  // Data columns as listed in the wrapper documentation, data bit 0 first.
  localparam logic [CHECK_W-1:0] REF_COLUMNS[DATA_W] = '{
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62,
      7'h64,
      7'h68
  };

  logic [DATA_W-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic              dec_single;
  logic              dec_double;

  hbd_secded_enc u_enc (
      .in_data (enc_data),
      .out_code(enc_code)
  );

  hbd_secded_dec u_dec (
      .in_code   (dec_code),
      .out_data  (dec_data),
      .out_single(dec_single),
      .out_double(dec_double)
  );

  int passed = 0;
  int failed = 0;
  logic [63:0] rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic logic [CHECK_W-1:0] ref_check(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) check ^= REF_COLUMNS[i];
    end
    return check;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endtask

  task automatic decode(logic [CODE_W-1:0] code);
    dec_code = code;
    #1;
  endtask

  // Returns the code word of data from the encoder, after checking it against
  // the reference matrix.
  task automatic encode(logic [DATA_W-1:0] data, output logic [CODE_W-1:0] code);
    enc_data = data;
    #1;
    code = enc_code;
    check(code == {ref_check(data), data}, $sformatf("encode %08h gave %010h", data, code));
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CHECK_W-1:0] syndrome;
    int weight;
    int row_weight[CHECK_W];
    bit matches_column;
    int column_index;

    // Reference matrix shape: distinct weight-3 columns, rows of 13 or 14
    for (int i = 0; i < DATA_W; i++) begin
      check($countones(REF_COLUMNS[i]) == 3, $sformatf("column %0d weight", i));
      for (int j = 0; j < i; j++) begin
        check(REF_COLUMNS[i] != REF_COLUMNS[j], $sformatf("columns %0d and %0d equal", j, i));
      end
    end
    for (int r = 0; r < CHECK_W; r++) begin
      row_weight[r] = 0;
      for (int i = 0; i < DATA_W; i++) row_weight[r] += REF_COLUMNS[i][r];
      check(row_weight[r] == 13 || row_weight[r] == 14, $sformatf(
            "row %0d weight %0d", r, row_weight[r]));
    end

    // Encoder columns, one data bit at a time
    for (int i = 0; i < DATA_W; i++) encode(32'd1 << i, code);

    // Clean words
    for (int w = 0; w < CLEAN_WORDS; w++) begin
      data = (w == 0) ? 32'h0 : (w == 1) ? 32'hFFFF_FFFF : rand32();
      encode(data, code);
      decode(code);
      check(dec_data == data && !dec_single && !dec_double, $sformatf(
            "clean %08h: data %08h single %0b double %0b", data, dec_data, dec_single, dec_double));
    end

    // Every single-bit error
    for (int w = 0; w < SINGLE_WORDS; w++) begin
      data = rand32();
      encode(data, code);
      for (int b = 0; b < CODE_W; b++) begin
        decode(code ^ (39'd1 << b));
        check(dec_data == data && dec_single && !dec_double, $sformatf(
              "single %08h bit %0d: data %08h single %0b double %0b",
              data,
              b,
              dec_data,
              dec_single,
              dec_double
              ));
      end
    end

    // Every double-bit error
    for (int w = 0; w < DOUBLE_WORDS; w++) begin
      data = (w == 0) ? 32'h0 : (w == 1) ? 32'hFFFF_FFFF : rand32();
      encode(data, code);
      for (int b0 = 0; b0 < CODE_W; b0++) begin
        for (int b1 = b0 + 1; b1 < CODE_W; b1++) begin
          decode(code ^ (39'd1 << b0) ^ (39'd1 << b1));
          check(dec_double && !dec_single, $sformatf(
                "double %08h bits %0d %0d: single %0b double %0b",
                data,
                b0,
                b1,
                dec_single,
                dec_double
                ));
        end
      end
    end

    // Every syndrome, applied through the check bits of a clean word
    data = rand32();
    encode(data, code);
    for (int s = 0; s < (1 << CHECK_W); s++) begin
      syndrome = s[CHECK_W-1:0];
      weight = $countones(syndrome);
      matches_column = 1'b0;
      column_index = 0;
      for (int i = 0; i < DATA_W; i++) begin
        if (REF_COLUMNS[i] == syndrome) begin
          matches_column = 1'b1;
          column_index   = i;
        end
      end
      decode(code ^ {syndrome, 32'h0});
      if (s == 0) begin
        check(dec_data == data && !dec_single && !dec_double, "syndrome 0");
      end else if (weight == 1) begin
        check(dec_data == data && dec_single && !dec_double, $sformatf("syndrome %02h", s));
      end else if (matches_column) begin
        check(dec_data == (data ^ (32'd1 << column_index)) && dec_single && !dec_double, $sformatf(
              "syndrome %02h", s));
      end else begin
        check(dec_data == data && !dec_single && dec_double, $sformatf("syndrome %02h", s));
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
