// Per-beat moment products and segment sums, closed at each segment end.
module hbd_moments_beat #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ing_beat_valid,
    ing_beat,
    seg_close,
    s0_f1,
    s1_f1,
    s2_f1,
    nb_f1,
    ns_f1,
    pk_f1,
    v_f1,
    vsq_f1,
    col_f1,
    tile_f1,
    first_line_f1,
    last_line_f1
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, each unit uses a subset
  `include "hbd_params.vh"
  `include "hbd_pixel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SETS = 2;  // all pixels, bright pixels
  localparam integer SET_A = 0;
  localparam integer SET_B = 1;
  localparam integer J_W = COORD_W - 2;  // beat in the segment, u / 4
  localparam integer JSQ_W = 2 * J_W;
  localparam integer VSQ_W = 2 * COORD_W;
  localparam integer P0_W = PIXEL_W + 2;  // sum of I over the beat
  localparam integer P1_W = PIXEL_W + 3;  // sum of k I, k = 0 to 3
  localparam integer P2_W = PIXEL_W + 4;  // sum of k^2 I
  localparam integer P0_HI_W = (P0_W > 16) ? P0_W - 16 : 1;
  localparam integer P1_HI_W = (P1_W > 16) ? P1_W - 16 : 1;
  localparam integer B1_W = PIXEL_W + 2 + COORD_W;  // sum of x I over the beat
  localparam integer B2_W = PIXEL_W + 2 + 2 * COORD_W;  // sum of x^2 I over the beat
  localparam integer SCNT_W = COORD_W + 1;  // pixels of a segment
  localparam integer CNT4_W = 3;  // pixels of a beat

  input clk;
  input rst_n;

  // FROM INGRESS
  input ing_beat_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input [ING_BEAT_W-1:0] ing_beat;  // frame events go to hbd_moments, u is a multiple of 4
  /* verilator lint_on UNUSEDSIGNAL */

  // CLOSED SEGMENT (F1)
  output reg seg_close;
  output reg [SETS*S0_W-1:0] s0_f1;
  output reg [SETS*S1_W-1:0] s1_f1;
  output reg [SETS*S2_W-1:0] s2_f1;
  output reg [SCNT_W-1:0] nb_f1;
  output reg [SCNT_W-1:0] ns_f1;
  output reg [PIXEL_W-1:0] pk_f1;
  output reg [COORD_W-1:0] v_f1;
  output reg [VSQ_W-1:0] vsq_f1;
  output reg [TCOL_W-1:0] col_f1;
  output reg [TILE_IDX_W-1:0] tile_f1;
  output reg first_line_f1;
  output reg last_line_f1;

  // BEAT DECODE
  wire [PIX_LANES*PIXEL_W-1:0] in_pix = ing_beat[ING_PIX_LSB+:PIX_LANES*PIXEL_W];
  wire [PIX_LANES-1:0] in_bright = ing_beat[ING_BRIGHT_LSB+:PIX_LANES];
  wire [PIX_LANES-1:0] in_sat = ing_beat[ING_SAT_LSB+:PIX_LANES];
  wire [J_W-1:0] in_j = ing_beat[ING_U_LSB+2+:J_W];
  wire [COORD_W-1:0] in_v = ing_beat[ING_V_LSB+:COORD_W];
  wire in_grid = ing_beat_valid && ing_beat[ING_GRID];

  // per-beat sums of I, k I and k^2 I, k the pixel in the beat
  function [P0_W+P1_W+P2_W-1:0] beat_sums;
    input [PIX_LANES*PIXEL_W-1:0] pix;
    input [PIX_LANES-1:0] keep;
    reg [P2_W-1:0] i0, i1, i2, i3;
    // The sums of I and of k I fit P0_W and P1_W bits, so their top bits stay zero.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [P2_W-1:0] s0, s1;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [P2_W-1:0] s2;
    begin
      i0 = {P2_W{1'b0}};
      i1 = {P2_W{1'b0}};
      i2 = {P2_W{1'b0}};
      i3 = {P2_W{1'b0}};
      if (keep[0]) i0[PIXEL_W-1:0] = pix[0*PIXEL_W+:PIXEL_W];
      if (keep[1]) i1[PIXEL_W-1:0] = pix[1*PIXEL_W+:PIXEL_W];
      if (keep[2]) i2[PIXEL_W-1:0] = pix[2*PIXEL_W+:PIXEL_W];
      if (keep[3]) i3[PIXEL_W-1:0] = pix[3*PIXEL_W+:PIXEL_W];
      s0 = i0 + i1 + i2 + i3;
      s1 = i1 + (i2 << 1) + (i3 << 1) + i3;
      s2 = i1 + (i2 << 2) + (i3 << 3) + i3;
      beat_sums = {s2, s1[P1_W-1:0], s0[P0_W-1:0]};
    end
  endfunction

  function [CNT4_W-1:0] count4;
    input [PIX_LANES-1:0] bits;
    begin
      count4 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  function [PIXEL_W-1:0] max2;
    input [PIXEL_W-1:0] a;
    input [PIXEL_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // CONTROL PIPELINE
  reg [2:0] pix_valid;  // M1 to M3 hold a beat in the grid
  reg [2:0] pix_close;  // M1 to M3 hold a segment's last beat
  reg close_m4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid <= 3'b000;
      pix_close <= 3'b000;
      close_m4  <= 1'b0;
    end else begin
      pix_valid <= {pix_valid[1:0], in_grid};
      pix_close <= {pix_close[1:0], in_grid && ing_beat[ING_SEG_END]};
      close_m4  <= pix_valid[2] && pix_close[2];
    end
  end

  // M1 BEAT SUMS
  reg [SETS*P0_W-1:0] p0_m1;
  reg [SETS*P1_W-1:0] p1_m1;
  reg [SETS*P2_W-1:0] p2_m1;
  reg [CNT4_W-1:0] nb_m1;
  reg [CNT4_W-1:0] ns_m1;
  reg [PIXEL_W-1:0] pk_m1;
  reg [J_W-1:0] j_m1;
  reg [JSQ_W-1:0] jsq_m1;
  reg [COORD_W-1:0] v_m1;
  reg [VSQ_W-1:0] vsq_m1;
  reg [TCOL_W-1:0] col_m1;
  reg [TILE_IDX_W-1:0] tile_m1;
  reg first_line_m1;
  reg last_line_m1;

  wire [P0_W+P1_W+P2_W-1:0] sums_all = beat_sums(in_pix, 4'b1111);
  wire [P0_W+P1_W+P2_W-1:0] sums_bright = beat_sums(in_pix, in_bright);
  wire [PIXEL_W-1:0] pk_lo = max2(in_pix[0*PIXEL_W+:PIXEL_W], in_pix[1*PIXEL_W+:PIXEL_W]);
  wire [PIXEL_W-1:0] pk_hi = max2(in_pix[2*PIXEL_W+:PIXEL_W], in_pix[3*PIXEL_W+:PIXEL_W]);

  always @(posedge clk) begin
    p0_m1[SET_A*P0_W+:P0_W] <= sums_all[0+:P0_W];
    p1_m1[SET_A*P1_W+:P1_W] <= sums_all[P0_W+:P1_W];
    p2_m1[SET_A*P2_W+:P2_W] <= sums_all[P0_W+P1_W+:P2_W];
    p0_m1[SET_B*P0_W+:P0_W] <= sums_bright[0+:P0_W];
    p1_m1[SET_B*P1_W+:P1_W] <= sums_bright[P0_W+:P1_W];
    p2_m1[SET_B*P2_W+:P2_W] <= sums_bright[P0_W+P1_W+:P2_W];
    nb_m1                   <= count4(in_bright);
    ns_m1                   <= count4(in_sat);
    pk_m1                   <= max2(pk_lo, pk_hi);
    j_m1                    <= in_j;
    jsq_m1                  <= in_j * in_j;
    v_m1                    <= in_v;
    vsq_m1                  <= in_v * in_v;
    col_m1                  <= ing_beat[ING_TCOL_LSB+:TCOL_W];
    tile_m1                 <= ing_beat[ING_TILE_LSB+:TILE_IDX_W];
    first_line_m1           <= ing_beat[ING_FIRST_LINE];
    last_line_m1            <= ing_beat[ING_LAST_LINE];
  end

  // M2 BEAT PRODUCTS
  // P0 and P1 are split into 16-bit digits, so that every product is 16x16
  // at most and the digits meet again in the M3 sums.
  reg [SETS*(J_W+16)-1:0] jp0_lo_m2;
  reg [SETS*(J_W+P0_HI_W)-1:0] jp0_hi_m2;
  reg [SETS*(J_W+16)-1:0] jp1_lo_m2;
  reg [SETS*(J_W+P1_HI_W)-1:0] jp1_hi_m2;
  reg [SETS*(JSQ_W+16)-1:0] sq_lo_m2;
  reg [SETS*(JSQ_W+P0_HI_W)-1:0] sq_hi_m2;
  reg [SETS*P0_W-1:0] p0_m2;
  reg [SETS*P1_W-1:0] p1_m2;
  reg [SETS*P2_W-1:0] p2_m2;
  reg [CNT4_W-1:0] nb_m2;
  reg [CNT4_W-1:0] ns_m2;
  reg [PIXEL_W-1:0] pk_m2;
  reg first_m2;
  reg [COORD_W-1:0] v_m2;
  reg [VSQ_W-1:0] vsq_m2;
  reg [TCOL_W-1:0] col_m2;
  reg [TILE_IDX_W-1:0] tile_m2;
  reg first_line_m2;
  reg last_line_m2;

  // M3 BEAT MOMENTS
  reg [SETS*P0_W-1:0] b0_m3;
  reg [SETS*B1_W-1:0] b1_m3;
  reg [SETS*B2_W-1:0] b2_m3;
  reg [CNT4_W-1:0] nb_m3;
  reg [CNT4_W-1:0] ns_m3;
  reg [PIXEL_W-1:0] pk_m3;
  reg first_m3;
  reg [COORD_W-1:0] v_m3;
  reg [VSQ_W-1:0] vsq_m3;
  reg [TCOL_W-1:0] col_m3;
  reg [TILE_IDX_W-1:0] tile_m3;
  reg first_line_m3;
  reg last_line_m3;

  // M4 SEGMENT SUMS
  wire [SETS*S0_W-1:0] seg_s0;
  wire [SETS*S1_W-1:0] seg_s1;
  wire [SETS*S2_W-1:0] seg_s2;

  genvar s;
  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set_beat
      reg  [16+P0_HI_W-1:0] p0_pad;
      reg  [16+P1_HI_W-1:0] p1_pad;
      wire [      P0_W-1:0] p0 = p0_m1[s*P0_W+:P0_W];
      wire [      P1_W-1:0] p1 = p1_m1[s*P1_W+:P1_W];

      always @(*) begin
        p0_pad = {(16 + P0_HI_W) {1'b0}};
        p1_pad = {(16 + P1_HI_W) {1'b0}};
        p0_pad[P0_W-1:0] = p0;
        p1_pad[P1_W-1:0] = p1;
      end

      always @(posedge clk) begin
        jp0_lo_m2[s*(J_W+16)+:J_W+16]              <= j_m1 * p0_pad[15:0];
        jp0_hi_m2[s*(J_W+P0_HI_W)+:J_W+P0_HI_W]    <= j_m1 * p0_pad[16+:P0_HI_W];
        jp1_lo_m2[s*(J_W+16)+:J_W+16]              <= j_m1 * p1_pad[15:0];
        jp1_hi_m2[s*(J_W+P1_HI_W)+:J_W+P1_HI_W]    <= j_m1 * p1_pad[16+:P1_HI_W];
        sq_lo_m2[s*(JSQ_W+16)+:JSQ_W+16]           <= jsq_m1 * p0_pad[15:0];
        sq_hi_m2[s*(JSQ_W+P0_HI_W)+:JSQ_W+P0_HI_W] <= jsq_m1 * p0_pad[16+:P0_HI_W];
        p0_m2[s*P0_W+:P0_W]                        <= p0;
        p1_m2[s*P1_W+:P1_W]                        <= p1;
        p2_m2[s*P2_W+:P2_W]                        <= p2_m1[s*P2_W+:P2_W];
      end

      // x I = 4 j P0 + P1 and x^2 I = 16 j^2 P0 + 8 j P1 + P2, with x = 4 j + k
      reg [B1_W-1:0] jp0_lo_ext;
      reg [B1_W-1:0] jp0_hi_ext;
      reg [B1_W-1:0] p1_ext;
      reg [B2_W-1:0] sq_lo_ext;
      reg [B2_W-1:0] sq_hi_ext;
      reg [B2_W-1:0] jp1_lo_ext;
      reg [B2_W-1:0] jp1_hi_ext;
      reg [B2_W-1:0] p2_ext;

      always @(*) begin
        jp0_lo_ext                   = {B1_W{1'b0}};
        jp0_hi_ext                   = {B1_W{1'b0}};
        p1_ext                       = {B1_W{1'b0}};
        sq_lo_ext                    = {B2_W{1'b0}};
        sq_hi_ext                    = {B2_W{1'b0}};
        jp1_lo_ext                   = {B2_W{1'b0}};
        jp1_hi_ext                   = {B2_W{1'b0}};
        p2_ext                       = {B2_W{1'b0}};
        jp0_lo_ext[J_W+16-1:0]       = jp0_lo_m2[s*(J_W+16)+:J_W+16];
        jp0_hi_ext[J_W+P0_HI_W-1:0]  = jp0_hi_m2[s*(J_W+P0_HI_W)+:J_W+P0_HI_W];
        p1_ext[P1_W-1:0]             = p1_m2[s*P1_W+:P1_W];
        sq_lo_ext[JSQ_W+16-1:0]      = sq_lo_m2[s*(JSQ_W+16)+:JSQ_W+16];
        sq_hi_ext[JSQ_W+P0_HI_W-1:0] = sq_hi_m2[s*(JSQ_W+P0_HI_W)+:JSQ_W+P0_HI_W];
        jp1_lo_ext[J_W+16-1:0]       = jp1_lo_m2[s*(J_W+16)+:J_W+16];
        jp1_hi_ext[J_W+P1_HI_W-1:0]  = jp1_hi_m2[s*(J_W+P1_HI_W)+:J_W+P1_HI_W];
        p2_ext[P2_W-1:0]             = p2_m2[s*P2_W+:P2_W];
      end

      wire [B1_W-1:0] b1_sum = (jp0_lo_ext << 2) + (jp0_hi_ext << 18) + p1_ext;
      wire [B2_W-1:0] b2_sum = (sq_lo_ext << 4) + (sq_hi_ext << 20) + (jp1_lo_ext << 3)
                             + (jp1_hi_ext << 19) + p2_ext;

      always @(posedge clk) begin
        b0_m3[s*P0_W+:P0_W] <= p0_m2[s*P0_W+:P0_W];
        b1_m3[s*B1_W+:B1_W] <= b1_sum;
        b2_m3[s*B2_W+:B2_W] <= b2_sum;
      end

      // segment accumulators
      wire [S0_W-1:0] add_s0;
      wire [S1_W-1:0] add_s1;
      wire [S2_W-1:0] add_s2;

      assign add_s0 = {{(S0_W - P0_W) {1'b0}}, b0_m3[s*P0_W+:P0_W]};
      assign add_s1 = {{(S1_W - B1_W) {1'b0}}, b1_m3[s*B1_W+:B1_W]};
      assign add_s2 = {{(S2_W - B2_W) {1'b0}}, b2_m3[s*B2_W+:B2_W]};

      hbd_moments_seg #(
          .W(S0_W)
      ) u_seg_s0 (
          .clk      (clk),
          .add_valid(pix_valid[2]),
          .add_first(first_m3),
          .add_value(add_s0),
          .seg_sum  (seg_s0[s*S0_W+:S0_W])
      );

      hbd_moments_seg #(
          .W(S1_W)
      ) u_seg_s1 (
          .clk      (clk),
          .add_valid(pix_valid[2]),
          .add_first(first_m3),
          .add_value(add_s1),
          .seg_sum  (seg_s1[s*S1_W+:S1_W])
      );

      hbd_moments_seg #(
          .W(S2_W)
      ) u_seg_s2 (
          .clk      (clk),
          .add_valid(pix_valid[2]),
          .add_first(first_m3),
          .add_value(add_s2),
          .seg_sum  (seg_s2[s*S2_W+:S2_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    nb_m2         <= nb_m1;
    ns_m2         <= ns_m1;
    pk_m2         <= pk_m1;
    first_m2      <= (j_m1 == {J_W{1'b0}});
    v_m2          <= v_m1;
    vsq_m2        <= vsq_m1;
    col_m2        <= col_m1;
    tile_m2       <= tile_m1;
    first_line_m2 <= first_line_m1;
    last_line_m2  <= last_line_m1;

    nb_m3         <= nb_m2;
    ns_m3         <= ns_m2;
    pk_m3         <= pk_m2;
    first_m3      <= first_m2;
    v_m3          <= v_m2;
    vsq_m3        <= vsq_m2;
    col_m3        <= col_m2;
    tile_m3       <= tile_m2;
    first_line_m3 <= first_line_m2;
    last_line_m3  <= last_line_m2;
  end

  // segment counts, peak and the closing beat's address
  reg [SCNT_W-1:0] seg_nb;
  reg [SCNT_W-1:0] seg_ns;
  reg [PIXEL_W-1:0] seg_pk;
  reg [COORD_W-1:0] v_m4;
  reg [VSQ_W-1:0] vsq_m4;
  reg [TCOL_W-1:0] col_m4;
  reg [TILE_IDX_W-1:0] tile_m4;
  reg first_line_m4;
  reg last_line_m4;

  always @(posedge clk) begin
    if (pix_valid[2]) begin
      seg_nb        <= (first_m3 ? {SCNT_W{1'b0}} : seg_nb) + {{(SCNT_W - CNT4_W) {1'b0}}, nb_m3};
      seg_ns        <= (first_m3 ? {SCNT_W{1'b0}} : seg_ns) + {{(SCNT_W - CNT4_W) {1'b0}}, ns_m3};
      seg_pk        <= first_m3 ? pk_m3 : max2(seg_pk, pk_m3);
      v_m4          <= v_m3;
      vsq_m4        <= vsq_m3;
      col_m4        <= col_m3;
      tile_m4       <= tile_m3;
      first_line_m4 <= first_line_m3;
      last_line_m4  <= last_line_m3;
    end
  end

  // F1 SEGMENT CLOSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_close <= 1'b0;
    end else begin
      seg_close <= close_m4;
    end
  end

  always @(posedge clk) begin
    if (close_m4) begin
      s0_f1         <= seg_s0;
      s1_f1         <= seg_s1;
      s2_f1         <= seg_s2;
      nb_f1         <= seg_nb;
      ns_f1         <= seg_ns;
      pk_f1         <= seg_pk;
      v_f1          <= v_m4;
      vsq_f1        <= vsq_m4;
      col_f1        <= col_m4;
      tile_f1       <= tile_m4;
      first_line_f1 <= first_line_m4;
      last_line_f1  <= last_line_m4;
    end
  end

endmodule
