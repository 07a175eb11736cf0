// Hsiao (39,32) SECDED decoder with single-bit correction.
module hbd_secded_dec (
    input  [38:0] in_code,
    output [31:0] out_data,
    output        out_single,
    output        out_double
);

  localparam integer DATA_W = 32;
  localparam integer CHECK_W = 7;

  // H matrix of hbd_secded_enc, column i (data bit i) at bits [7*i+6:7*i].
  // The two constants must stay identical.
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

  wire [ DATA_W-1:0] data = in_code[DATA_W-1:0];
  wire [CHECK_W-1:0] check = in_code[DATA_W+:CHECK_W];

  // SYNDROME
  wire [CHECK_W-1:0] syndrome;

  genvar row;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = row_mask(row);
      assign syndrome[row] = ^(data & MASK) ^ check[row];
    end
  endgenerate

  // ERROR LOCATION
  wire [ DATA_W-1:0] data_flip;
  wire [CHECK_W-1:0] check_flip;

  genvar column;
  generate
    for (column = 0; column < DATA_W; column = column + 1) begin : g_data_match
      assign data_flip[column] = (syndrome == H_COLUMNS[column*CHECK_W+:CHECK_W]);
    end
    for (column = 0; column < CHECK_W; column = column + 1) begin : g_check_match
      assign check_flip[column] = (syndrome == (1 << column));
    end
  endgenerate

  assign out_data   = data ^ data_flip;
  assign out_single = (|data_flip) | (|check_flip);
  assign out_double = (|syndrome) & ~out_single;

endmodule
