// Synchronous first-word fall-through FIFO on flops or a 1R1W RAM.
module hbd_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter CW = $clog2(DEPTH + 1)
) (
    input              clk,
    input              rst_n,
    input              in_valid,
    output             in_ready,
    input  [WIDTH-1:0] in_data,
    output             out_valid,
    input              out_ready,
    output [WIDTH-1:0] out_data,
    output [   CW-1:0] count
);

  localparam integer FLOP_MAX_BITS = 4096;
  localparam USE_RAM = (WIDTH * DEPTH > FLOP_MAX_BITS);
  localparam integer PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;  // pointer width
  localparam integer DEPTH_INT = DEPTH;
  localparam integer LAST_INT = DEPTH - 1;
  localparam [CW-1:0] FULL = DEPTH_INT[CW-1:0];
  localparam [PW-1:0] LAST = LAST_INT[PW-1:0];

  // OCCUPANCY
  // in_ready depends on the count alone. A full FIFO takes no push even in a
  // cycle that pops.
  reg  [CW-1:0] count_q;
  wire          push = in_valid && in_ready;
  wire          pop = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CW{1'b0}};
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign in_ready = (count_q != FULL);
  assign count    = count_q;

  generate
    if (!USE_RAM) begin : g_flop

      // FLOP STORAGE
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [   PW-1:0] wr_ptr_q;
      reg [   PW-1:0] rd_ptr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {PW{1'b0}};
          rd_ptr_q <= {PW{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_q <= (wr_ptr_q == LAST) ? {PW{1'b0}} : wr_ptr_q + 1'b1;
          end
          if (pop) begin
            rd_ptr_q <= (rd_ptr_q == LAST) ? {PW{1'b0}} : rd_ptr_q + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_q] <= in_data;
        end
      end

      assign out_valid = (count_q != {CW{1'b0}});
      assign out_data  = mem[rd_ptr_q];

    end else begin : g_ram

      // RAM STORAGE BEHIND A TWO-WORD OUTPUT BUFFER
      // The output buffer holds the oldest words and the RAM read port holds
      // the next one. A push goes to the RAM whenever the RAM or the read port
      // holds older words or the buffer is full. While the RAM holds words,
      // the buffer and the read port hold at least two, so the buffer never
      // runs dry and out_valid equals count != 0. The RAM therefore needs only
      // DEPTH - 2 words.
      localparam integer RAM_WORDS = (DEPTH > 3) ? DEPTH - 2 : 1;
      localparam integer RAM_LAST_INT = RAM_WORDS - 1;
      localparam integer RPW = (RAM_WORDS > 1) ? $clog2(RAM_WORDS) : 1;
      localparam [RPW-1:0] RAM_LAST = RAM_LAST_INT[RPW-1:0];

      reg  [  RPW-1:0] wr_ptr_q;
      reg  [  RPW-1:0] rd_ptr_q;
      reg  [   CW-1:0] ram_count_q;  // words in the RAM not yet read
      reg              stage_valid_q;  // RAM rdata holds an unread word
      reg  [      1:0] buf_count_q;
      reg  [WIDTH-1:0] buf0_q;  // oldest word
      reg  [WIDTH-1:0] buf1_q;
      wire [WIDTH-1:0] ram_rdata;

      wire [      1:0] buf_kept = buf_count_q - {1'b0, pop};
      wire             move = stage_valid_q && (buf_kept != 2'd2);
      wire [      1:0] buf_moved = buf_kept + {1'b0, move};
      wire             stage_left = stage_valid_q && !move;
      wire             ram_empty = (ram_count_q == {CW{1'b0}});
      wire             direct = push && ram_empty && (buf_moved != 2'd2);
      wire             ram_write = push && !direct;
      wire             ram_read = !ram_empty && !stage_left;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q      <= {RPW{1'b0}};
          rd_ptr_q      <= {RPW{1'b0}};
          ram_count_q   <= {CW{1'b0}};
          stage_valid_q <= 1'b0;
          buf_count_q   <= 2'd0;
        end else begin
          if (ram_write) begin
            wr_ptr_q <= (wr_ptr_q == RAM_LAST) ? {RPW{1'b0}} : wr_ptr_q + 1'b1;
          end
          if (ram_read) begin
            rd_ptr_q <= (rd_ptr_q == RAM_LAST) ? {RPW{1'b0}} : rd_ptr_q + 1'b1;
          end
          if (ram_write && !ram_read) begin
            ram_count_q <= ram_count_q + 1'b1;
          end else if (ram_read && !ram_write) begin
            ram_count_q <= ram_count_q - 1'b1;
          end
          stage_valid_q <= stage_left || ram_read;
          buf_count_q   <= buf_moved + {1'b0, direct};
        end
      end

      // Buffer slots after the pop, then the stage word, then the new word
      always @(posedge clk) begin
        if (buf_kept == 2'd0) begin
          if (move) begin
            buf0_q <= ram_rdata;
          end else if (direct) begin
            buf0_q <= in_data;
          end
        end else if (pop) begin
          buf0_q <= buf1_q;
        end

        if (buf_kept == 2'd0 && move && direct) begin
          buf1_q <= in_data;
        end else if (buf_kept == 2'd1) begin
          if (move) begin
            buf1_q <= ram_rdata;
          end else if (direct) begin
            buf1_q <= in_data;
          end
        end
      end

      hbd_ram_1r1w #(
          .WORDS(RAM_WORDS),
          .WIDTH(WIDTH),
          .AW   (RPW)
      ) u_ram (
          .clk  (clk),
          .we   (ram_write),
          .waddr(wr_ptr_q),
          .wdata(in_data),
          .re   (ram_read),
          .raddr(rd_ptr_q),
          .rdata(ram_rdata)
      );

      assign out_valid = (buf_count_q != 2'd0);
      assign out_data  = buf0_q;

    end
  endgenerate

endmodule
