// CRC-32 (IEEE 802.3, reflected) over 16 bytes per cycle.
module hbd_crc32 (
    input          clk,
    input          rst_n,
    input          in_init,
    input          in_valid,
    input  [127:0] in_data,
    output [ 31:0] out_crc
);

  localparam integer CRC_W = 32;
  localparam integer DATA_W = 128;
  localparam integer IN_W = CRC_W + DATA_W;
  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [CRC_W-1:0] CRC_XOROUT = 32'hFFFFFFFF;

  // BIT-SERIAL DEFINITION
  // Data bit 0 goes first, which is byte 0 LSB first.
  function [CRC_W-1:0] crc_serial;
    input [CRC_W-1:0] poly;
    input [CRC_W-1:0] crc_in;
    input [DATA_W-1:0] data;
    integer bit_index;
    reg [CRC_W-1:0] crc;
    reg feedback;
    begin
      crc = crc_in;
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        feedback = crc[0] ^ data[bit_index];
        crc = crc >> 1;
        if (feedback) begin
          crc = crc ^ poly;
        end
      end
      crc_serial = crc;
    end
  endfunction

  // UPDATE MATRIX
  // The update is linear in {data, crc}, so column i is the serial result for
  // unit input i. Row j sits at UPDATE_MATRIX[IN_W*j+:IN_W].
  function [CRC_W*IN_W-1:0] update_matrix;
    input [CRC_W-1:0] poly;
    integer in_index;
    integer row;
    reg [IN_W-1:0] unit;
    reg [CRC_W-1:0] column;
    begin
      for (in_index = 0; in_index < IN_W; in_index = in_index + 1) begin
        unit   = {{(IN_W - 1) {1'b0}}, 1'b1} << in_index;
        column = crc_serial(poly, unit[CRC_W-1:0], unit[IN_W-1:CRC_W]);
        for (row = 0; row < CRC_W; row = row + 1) begin
          update_matrix[IN_W*row+in_index] = column[row];
        end
      end
    end
  endfunction

  localparam [CRC_W*IN_W-1:0] UPDATE_MATRIX = update_matrix(POLY_REFLECTED);

  reg  [CRC_W-1:0] crc_q;
  wire [CRC_W-1:0] crc_base = in_init ? CRC_INIT : crc_q;
  wire [ IN_W-1:0] update_in = {in_data, crc_base};
  wire [CRC_W-1:0] crc_next;

  genvar row;
  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : g_update
      assign crc_next[row] = ^(update_in & UPDATE_MATRIX[IN_W*row+:IN_W]);
    end
  endgenerate

  // CRC REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (in_valid) begin
      crc_q <= crc_next;
    end else if (in_init) begin
      crc_q <= CRC_INIT;
    end
  end

  assign out_crc = crc_q ^ CRC_XOROUT;

endmodule
