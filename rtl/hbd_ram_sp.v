// Single-port RAM wrapper, behavioral or tiled on ASAP7 macros.
module hbd_ram_sp #(
    parameter WORDS = 256,
    parameter WIDTH = 39,
    parameter AW = $clog2(WORDS),
    parameter MACRO_SMALL = 0
) (
    input              clk,
    input              en,
    input              we,
    input  [   AW-1:0] addr,
    input  [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

  localparam integer FLOP_MAX_BITS = 4096;

`ifdef HBD_ASAP7
  localparam MACRO_BUILD = 1'b1;
`else
  localparam MACRO_BUILD = 1'b0;
`endif
  localparam USE_MACRO = MACRO_BUILD && (WORDS * WIDTH > FLOP_MAX_BITS || MACRO_SMALL != 0);

  // MACRO SHAPES
  localparam integer SHAPE_FAKERAM7_2048X39 = 0;
  localparam integer SHAPE_FAKERAM7_256X256 = 1;
  localparam integer SHAPE_FAKERAM7_256X34 = 2;
  localparam integer SHAPE_FAKERAM7_256X32 = 3;
  localparam integer SHAPE_FAKERAM7_128X64 = 4;
  localparam integer SHAPE_FAKERAM7_64X256 = 5;
  localparam integer SHAPE_FAKERAM7_64X28 = 6;
  localparam integer SHAPE_FAKERAM7_64X25 = 7;
  localparam integer SHAPE_FAKERAM7_64X21 = 8;
  localparam integer SHAPE_FAKERAM_256X128 = 9;
  localparam integer SHAPE_FAKERAM_256X64 = 10;
  localparam integer SHAPE_FAKERAM_512X8 = 11;
  localparam integer SHAPE_FAKERAM_64X22 = 12;
  localparam integer SHAPE_FAKERAM_64X20 = 13;
  localparam integer SHAPE_FAKERAM_32X46 = 14;
  localparam integer SHAPE_FAKEREGFILE_128X64 = 15;
  localparam integer SHAPE_FAKEREGFILE_64X64 = 16;
  localparam integer SHAPE_FAKEREGFILE_32X46 = 17;

  localparam integer SHAPES = 18;

  // Words, bits and footprint in 0.01 um2. The footprint is the LEF size
  // grown by the 2 um placement halo on each side.
  function [3*32-1:0] shape_table;
    input integer shape;
    begin
      case (shape)
        SHAPE_FAKERAM7_2048X39: shape_table = {32'd2048, 32'd39, 32'd415070};
        SHAPE_FAKERAM7_256X256: shape_table = {32'd256, 32'd256, 32'd327800};
        SHAPE_FAKERAM7_256X34: shape_table = {32'd256, 32'd34, 32'd59478};
        SHAPE_FAKERAM7_256X32: shape_table = {32'd256, 32'd32, 32'd56856};
        SHAPE_FAKERAM7_128X64: shape_table = {32'd128, 32'd64, 32'd53043};
        SHAPE_FAKERAM7_64X256: shape_table = {32'd64, 32'd256, 32'd189230};
        SHAPE_FAKERAM7_64X28: shape_table = {32'd64, 32'd28, 32'd18630};
        SHAPE_FAKERAM7_64X25: shape_table = {32'd64, 32'd25, 32'd17110};
        SHAPE_FAKERAM7_64X21: shape_table = {32'd64, 32'd21, 32'd14455};
        SHAPE_FAKERAM_256X128: shape_table = {32'd256, 32'd128, 32'd182336};
        SHAPE_FAKERAM_256X64: shape_table = {32'd256, 32'd64, 32'd95312};
        SHAPE_FAKERAM_512X8: shape_table = {32'd512, 32'd8, 32'd37628};
        SHAPE_FAKERAM_64X22: shape_table = {32'd64, 32'd22, 32'd15033};
        SHAPE_FAKERAM_64X20: shape_table = {32'd64, 32'd20, 32'd14166};
        SHAPE_FAKERAM_32X46: shape_table = {32'd32, 32'd46, 32'd15322};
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
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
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

      // ADDRESS AND DATA SPLIT
      wire [       XAW-1:0] addr_ext;
      wire [     PAD_W-1:0] wdata_pad;
      wire [     ROW_W-1:0] row_index;
      wire [      ROWS-1:0] row_hits;
      wire [ROWS*PAD_W-1:0] row_rdata;

      if (XAW > AW) begin : g_addr_pad
        assign addr_ext = {{(XAW - AW) {1'b0}}, addr};
      end else begin : g_addr_full
        assign addr_ext = addr;
      end

      if (PAD_W > WIDTH) begin : g_wdata_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_wdata_full
        assign wdata_pad = wdata;
      end

      if (ROWS > 1) begin : g_row_index
        assign row_index = addr_ext[MACRO_AW+:ROW_W];
      end else begin : g_row_zero
        assign row_index = {ROW_W{1'b0}};
      end

      // TILES
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;

        assign row_hits[row] = (row_index == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire                  tile_ce = en && row_hits[row];
          wire [  MACRO_AW-1:0] tile_addr = addr_ext[MACRO_AW-1:0];
          wire [MACRO_BITS-1:0] tile_wdata = wdata_pad[col*MACRO_BITS+:MACRO_BITS];
          wire [MACRO_BITS-1:0] tile_rdata;

          case (SHAPE)
            SHAPE_FAKERAM7_2048X39: begin : g_fakeram7_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_256X256: begin : g_fakeram7_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_256X34: begin : g_fakeram7_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_256X32: begin : g_fakeram7_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_128X64: begin : g_fakeram7_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_64X256: begin : g_fakeram7_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_64X28: begin : g_fakeram7_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_64X25: begin : g_fakeram7_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM7_64X21: begin : g_fakeram7_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_256X128: begin : g_fakeram_256x128
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_256X64: begin : g_fakeram_256x64
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_512X8: begin : g_fakeram_512x8
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_64X22: begin : g_fakeram_64x22
              fakeram_64x22 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_64X20: begin : g_fakeram_64x20
              fakeram_64x20 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKERAM_32X46: begin : g_fakeram_32x46
              fakeram_32x46 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            SHAPE_FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
              wire                  tile_read = tile_ce && !we;
              wire                  tile_write = tile_ce && we;
              wire [MACRO_BITS-1:0] tile_wmask = {MACRO_BITS{1'b1}};

              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_addr),
                  .waddr_in (tile_addr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask),
                  .rdata_out(tile_rdata)
              );
            end
            SHAPE_FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
              wire                  tile_read = tile_ce && !we;
              wire                  tile_write = tile_ce && we;
              wire [MACRO_BITS-1:0] tile_wmask = {MACRO_BITS{1'b1}};

              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_addr),
                  .waddr_in (tile_addr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask),
                  .rdata_out(tile_rdata)
              );
            end
            SHAPE_FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
              wire                  tile_read = tile_ce && !we;
              wire                  tile_write = tile_ce && we;
              wire [MACRO_BITS-1:0] tile_wmask = {MACRO_BITS{1'b1}};

              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_read),
                  .wen_in   (tile_write),
                  .raddr_in (tile_addr),
                  .waddr_in (tile_addr),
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
      // keeps the last word itself to hold rdata across idle and write cycles.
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
        macro_out_q <= en && !we;
        if (en && !we) begin
          row_sel_q <= row_hits;
        end
        if (macro_out_q) begin
          hold_q <= row_mux;
        end
      end

      assign rdata = macro_out_q ? row_mux : hold_q;
`endif
    end
  endgenerate

endmodule
