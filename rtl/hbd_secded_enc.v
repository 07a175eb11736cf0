// Hsiao (39,32) SECDED encoder.
module hbd_secded_enc (
    input  [31:0] in_data,
    output [38:0] out_code
);

  localparam integer DATA_W = 32;
  localparam integer CHECK_W = 7;

  // H MATRIX
  // Every data column has weight 3 and the check columns are unit vectors.
  // Rows 0 and 1 cover 13 data bits, rows 2 to 6 cover 14.
  //
  //           data bits 31..0                       check 6..0
  //   row 0   00010001 00101100 01001011 00101101   0000001
  //   row 1   00100010 01010100 10010101 01010110   0000010
  //   row 2   01000100 10011001 00100110 10011011   0000100
  //   row 3   10001000 11100010 00111000 11100011   0001000
  //   row 4   00001111 00000011 11000000 11111100   0010000
  //   row 5   11110000 00000011 11111111 00000000   0100000
  //   row 6   11111111 11111100 00000000 00000000   1000000
  //
  // Column i (data bit i) sits at H_COLUMNS[7*i+6:7*i] with row 0 as its LSB.
  // hbd_secded_dec holds the same constant, and the two must stay identical.
  localparam [DATA_W*CHECK_W-1:0] H_COLUMNS = {
    7'h68,
    7'h64,
    7'h62,
    7'h61,
    7'h58,
    7'h54,
    7'h52,
    7'h51,
    7'h4c,
    7'h4a,
    7'h49,
    7'h46,
    7'h45,
    7'h43,
    7'h38,
    7'h34,
    7'h32,
    7'h31,
    7'h2c,
    7'h2a,
    7'h29,
    7'h26,
    7'h25,
    7'h23,
    7'h1c,
    7'h1a,
    7'h19,
    7'h16,
    7'h15,
    7'h13,
    7'h0e,
    7'h0d
  };

  function [DATA_W-1:0] row_mask;
    input integer row;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        row_mask[bit_index] = H_COLUMNS[bit_index*CHECK_W+row];
      end
    end
  endfunction

  // CHECK BITS
  wire [CHECK_W-1:0] check;

  genvar row;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = row_mask(row);
      assign check[row] = ^(in_data & MASK);
    end
  endgenerate

  assign out_code = {check, in_data};

endmodule
