// One-write one-read RAM wrapper, behavioral or tiled on ASAP7 register files.
module hbd_ram_1r1w #(
    parameter WORDS = 64,
    parameter WIDTH = 64,
    parameter AW = $clog2(WORDS)
) (
    input              clk,
    input              we,
    input  [   AW-1:0] waddr,
    input  [WIDTH-1:0] wdata,
    input              re,
    input  [   AW-1:0] raddr,
    output [WIDTH-1:0] rdata
);

  localparam integer FLOP_MAX_BITS = 4096;

`ifdef HBD_ASAP7
  localparam MACRO_BUILD = 1'b1;
`else
  localparam MACRO_BUILD = 1'b0;
`endif
  localparam USE_MACRO = MACRO_BUILD && (WORDS * WIDTH > FLOP_MAX_BITS);

  // MACRO SHAPES
  localparam integer SHAPE_FAKEREGFILE_128X64 = 0;
  localparam integer SHAPE_FAKEREGFILE_64X64 = 1;
  localparam integer SHAPE_FAKEREGFILE_32X46 = 2;

  localparam integer SHAPES = 3;

  // Words, bits and footprint in 0.01 um2. The footprint is the LEF size
  // grown by the 2 um placement halo on each side.
  function [3*32-1:0] shape_table;
    input integer shape;
    begin
      case (shape)
        SHAPE_FAKEREGFILE_128X64: shape_table = {32'd128, 32'd64, 32'd46474};
        SHAPE_FAKEREGFILE_64X64: shape_table = {32'd64, 32'd64, 32'd39552};
        SHAPE_FAKEREGFILE_32X46: shape_table = {32'd32, 32'd46, 32'd20966};
        default: shape_table = {32'd1, 32'd1, 32'hFFFFFFFF};
      endcase
    end
  endfunction

  localparam integer FIELD_FOOTPRINT = 0;
  localparam integer FIELD_BITS = 1;
  localparam integer FIELD_WORDS = 2;

  function integer shape_field;
    input integer shape;
    input integer field;
    reg [3*32-1:0] entry;
    begin
      entry = shape_table(shape);
      shape_field = entry[32*field+:32];
    end
  endfunction

  // Smallest total footprint wins, and the first shape in the list wins a tie.
  function integer best_shape;
    input integer words;
    input integer bits;
    integer shape;
    integer cost;
    integer best_cost;
    integer macro_words;
    integer macro_bits;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPES; shape = shape + 1) begin
        macro_words = shape_field(shape, FIELD_WORDS);
        macro_bits = shape_field(shape, FIELD_BITS);
        cost = ((words + macro_words - 1) / macro_words) * ((bits + macro_bits - 1) / macro_bits) *
            shape_field(shape, FIELD_FOOTPRINT);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  generate
    if (!USE_MACRO) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:WORDS-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro
`ifdef HBD_ASAP7
      localparam integer SHAPE = best_shape(WORDS, WIDTH);
      localparam integer MACRO_WORDS = shape_field(SHAPE, FIELD_WORDS);
      localparam integer MACRO_BITS = shape_field(SHAPE, FIELD_BITS);
      localparam integer MACRO_AW = $clog2(MACRO_WORDS);
      localparam integer ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * MACRO_BITS;
      localparam integer XAW = (AW > MACRO_AW) ? AW : MACRO_AW;

      // WRITE BUFFER
      // Writes reach the macro one cycle late and reads of the buffered word
      // are served from the buffer. The macro therefore never has to resolve
      // a read and a write of one word in the same cycle. The buffer flags
      // start unknown, which can only affect the first clock edge, before any
      // write has been accepted.
      reg             wbuf_valid_q;
      reg [   AW-1:0] wbuf_addr_q;
      reg [WIDTH-1:0] wbuf_data_q;

      always @(posedge clk) begin
        wbuf_valid_q <= we;
        if (we) begin
          wbuf_addr_q <= waddr;
          wbuf_data_q <= wdata;
        end
      end

      wire                  wbuf_hit = wbuf_valid_q && (wbuf_addr_q == raddr);

      // ADDRESS AND DATA SPLIT
      wire [       XAW-1:0] raddr_ext;
      wire [       XAW-1:0] waddr_ext;
      wire [     PAD_W-1:0] wdata_pad;
      wire [     ROW_W-1:0] rrow_index;
      wire [     ROW_W-1:0] wrow_index;
      wire [      ROWS-1:0] rrow_hits;
      wire [      ROWS-1:0] wrow_hits;
      wire [ROWS*PAD_W-1:0] row_rdata;

      if (XAW > AW) begin : g_addr_pad
        assign raddr_ext = {{(XAW - AW) {1'b0}}, raddr};
        assign waddr_ext = {{(XAW - AW) {1'b0}}, wbuf_addr_q};
      end else begin : g_addr_full
        assign raddr_ext = raddr;
        assign waddr_ext = wbuf_addr_q;
      end

      if (PAD_W > WIDTH) begin : g_wdata_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wbuf_data_q};
      end else begin : g_wdata_full
        assign wdata_pad = wbuf_data_q;
      end

      if (ROWS > 1) begin : g_row_index
        assign rrow_index = raddr_ext[MACRO_AW+:ROW_W];
        assign wrow_index = waddr_ext[MACRO_AW+:ROW_W];
      end else begin : g_row_zero
        assign rrow_index = {ROW_W{1'b0}};
        assign wrow_index = {ROW_W{1'b0}};
      end

      // TILES
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;

        assign rrow_hits[row] = (rrow_index == ROW_ID);
        assign wrow_hits[row] = (wrow_index == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire                  tile_read = re && rrow_hits[row];
          wire                  tile_write = wbuf_valid_q && wrow_hits[row];
          wire [  MACRO_AW-1:0] tile_raddr = raddr_ext[MACRO_AW-1:0];
          wire [  MACRO_AW-1:0] tile_waddr = waddr_ext[MACRO_AW-1:0];
          wire [MACRO_BITS-1:0] tile_wdata = wdata_pad[col*MACRO_BITS+:MACRO_BITS];
          wire [MACRO_BITS-1:0] tile_wmask = {MACRO_BITS{1'b1}};
          wire [MACRO_BITS-1:0] tile_rdata;

          case (SHAPE)
            SHAPE_FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_raddr),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask),
                  .rdata_out(tile_rdata)
              );
            end
            SHAPE_FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_raddr),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask),
                  .rdata_out(tile_rdata)
              );
            end
            SHAPE_FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_raddr),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask),
                  .rdata_out(tile_rdata)
              );
            end
            default:
            begin : g_none
              assign tile_rdata = {MACRO_BITS{1'b0}};
            end
          endcase

          assign row_rdata[row*PAD_W+col*MACRO_BITS+:MACRO_BITS] = tile_rdata;
        end
      end

      // READ MUX AND HOLD
      // Macro outputs are only valid the cycle after a read, so the wrapper
      // keeps the last word itself. The same register returns a word taken
      // from the write buffer.
      reg                 macro_out_q;
      reg     [ ROWS-1:0] row_sel_q;
      reg     [WIDTH-1:0] hold_q;
      reg     [WIDTH-1:0] row_mux;

      integer             mux_row;
      always @* begin
        row_mux = {WIDTH{1'b0}};
        for (mux_row = 0; mux_row < ROWS; mux_row = mux_row + 1) begin
          row_mux = row_mux | (row_rdata[mux_row*PAD_W+:WIDTH] & {WIDTH{row_sel_q[mux_row]}});
        end
      end

      always @(posedge clk) begin
        macro_out_q <= re && !wbuf_hit;
        if (re) begin
          row_sel_q <= rrow_hits;
        end
        if (re && wbuf_hit) begin
          hold_q <= wbuf_data_q;
        end else if (macro_out_q) begin
          hold_q <= row_mux;
        end
      end

      assign rdata = macro_out_q ? row_mux : hold_q;
`endif
    end
  endgenerate

endmodule
