// Raster moments from the pixel beats, folded per band and sent as in-order tokens.
module hbd_moments #(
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
    ing_ctx_valid,
    ing_ctx,
    mom_valid,
    mom_kind,
    mom_tile,
    mom_data,
    mom_release_valid,
    mom_release_bank,
    mom_release_bank_valid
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
  localparam integer B1_W = PIXEL_W + 2 + COORD_W;  // sum of x I over the beat
  localparam integer B2_W = PIXEL_W + 2 + 2 * COORD_W;  // sum of x^2 I over the beat
  localparam integer SCNT_W = COORD_W + 1;  // pixels of a segment
  localparam integer CNT4_W = 3;  // pixels of a beat

  localparam integer VS0_W = COORD_W + S0_W;
  localparam integer VS1_W = COORD_W + S1_W;
  localparam integer VSQS0_W = VSQ_W + S0_W;

  // Event pipeline word: {clear persist, history reset, bank valid, bank, discard, accept, start, discard prev}
  localparam integer EVT_DISC_PREV = 0;
  localparam integer EVT_START = 1;
  localparam integer EVT_ACCEPT = 2;
  localparam integer EVT_DISCARD = 3;
  localparam integer EVT_BANK = 4;
  localparam integer EVT_BANK_VALID = 5;
  localparam integer EVT_HIST = 6;
  localparam integer EVT_CP = 7;
  localparam integer EVT_W = 8;
  localparam integer EVT_STAGES = 10;  // M1 to M4, F1 to F6
  localparam integer EVT_F5 = 8;
  localparam integer EVT_F6 = 9;

  input clk;
  input rst_n;

  // FROM INGRESS
  input ing_beat_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input [ING_BEAT_W-1:0] ing_beat;  // bits 1:0 of the tile-local x are always zero
  input [CTX_W-1:0] ing_ctx;  // three flags and the bank are taken on their own
  /* verilator lint_on UNUSEDSIGNAL */
  input ing_ctx_valid;

  // TOKEN STREAM
  output reg mom_valid;
  output reg [1:0] mom_kind;
  output reg [TILE_IDX_W-1:0] mom_tile;
  output reg [MTOK_W-1:0] mom_data;
  output reg mom_release_valid;
  output reg mom_release_bank;
  output reg mom_release_bank_valid;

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
    // the sums of I and of k I fit P0_W and P1_W bits, so their top bits stay zero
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
  reg [3:0] fold_valid;  // F1 to F4 hold a segment fold
  reg [EVT_STAGES*EVT_W-1:0] evt_pipe;
  reg [CTX_W-1:0] ctx_new_q;  // context of the latest start

  wire [EVT_W-1:0] evt_m0 = {
    ctx_new_q[CTX_CLR_PERSIST],
    ctx_new_q[CTX_HIST_RESET],
    ctx_new_q[CTX_BANK_VALID],
    ctx_new_q[CTX_BANK],
    ing_beat_valid && ing_beat[ING_DISCARD],
    ing_beat_valid && ing_beat[ING_ACCEPT],
    ing_beat_valid && ing_beat[ING_START],
    ing_beat_valid && ing_beat[ING_DISCARD_PREV]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid  <= 3'b000;
      pix_close  <= 3'b000;
      close_m4   <= 1'b0;
      fold_valid <= 4'b0000;
      evt_pipe   <= {(EVT_STAGES * EVT_W) {1'b0}};
    end else begin
      pix_valid  <= {pix_valid[1:0], in_grid};
      pix_close  <= {pix_close[1:0], in_grid && ing_beat[ING_SEG_END]};
      close_m4   <= pix_valid[2] && pix_close[2];
      fold_valid <= {fold_valid[2:0], close_m4};
      evt_pipe   <= {evt_pipe[(EVT_STAGES-1)*EVT_W-1:0], evt_m0};
    end
  end

  always @(posedge clk) begin
    if (ing_ctx_valid) begin
      ctx_new_q <= ing_ctx;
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
  // j P0 and j P1 are 8 x 20 bits at most. j^2 P0 is split into two 16-bit
  // digits of P0 so that the stage holds one 16x16 multiply.
  reg [SETS*(J_W+P0_W)-1:0] jp0_m2;
  reg [SETS*(J_W+P1_W)-1:0] jp1_m2;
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
      reg [16+P0_HI_W-1:0] p0_pad;
      wire [P0_W-1:0] p0 = p0_m1[s*P0_W+:P0_W];
      wire [B2_W-1:0] b2_sum;
      wire [B2_W-1:0] sq_lo_term;
      wire [B2_W-1:0] sq_hi_term;
      wire [B2_W-1:0] jp1_term;
      wire [B2_W-1:0] p2_term;
      wire [B1_W-1:0] jp0_term;
      wire [B1_W-1:0] p1_term;
      reg [B2_W-1:0] sq_lo_ext;
      reg [B2_W-1:0] sq_hi_ext;
      reg [B2_W-1:0] jp1_ext;
      reg [B2_W-1:0] p2_ext;
      reg [B1_W-1:0] jp0_ext;
      reg [B1_W-1:0] p1_ext;

      always @(*) begin
        p0_pad = {(16 + P0_HI_W) {1'b0}};
        p0_pad[P0_W-1:0] = p0;
      end

      always @(posedge clk) begin
        jp0_m2[s*(J_W+P0_W)+:J_W+P0_W]             <= j_m1 * p0;
        jp1_m2[s*(J_W+P1_W)+:J_W+P1_W]             <= j_m1 * p1_m1[s*P1_W+:P1_W];
        sq_lo_m2[s*(JSQ_W+16)+:JSQ_W+16]           <= jsq_m1 * p0_pad[15:0];
        sq_hi_m2[s*(JSQ_W+P0_HI_W)+:JSQ_W+P0_HI_W] <= jsq_m1 * p0_pad[16+:P0_HI_W];
        p0_m2[s*P0_W+:P0_W]                        <= p0;
        p1_m2[s*P1_W+:P1_W]                        <= p1_m1[s*P1_W+:P1_W];
        p2_m2[s*P2_W+:P2_W]                        <= p2_m1[s*P2_W+:P2_W];
      end

      // x I = 4 j P0 + P1 and x^2 I = 16 j^2 P0 + 8 j P1 + P2, with x = 4 j + k
      always @(*) begin
        sq_lo_ext = {B2_W{1'b0}};
        sq_hi_ext = {B2_W{1'b0}};
        jp1_ext   = {B2_W{1'b0}};
        p2_ext    = {B2_W{1'b0}};
        jp0_ext   = {B1_W{1'b0}};
        p1_ext    = {B1_W{1'b0}};
        sq_lo_ext[JSQ_W+16-1:0] = sq_lo_m2[s*(JSQ_W+16)+:JSQ_W+16];
        sq_hi_ext[JSQ_W+P0_HI_W-1:0] = sq_hi_m2[s*(JSQ_W+P0_HI_W)+:JSQ_W+P0_HI_W];
        jp1_ext[J_W+P1_W-1:0] = jp1_m2[s*(J_W+P1_W)+:J_W+P1_W];
        p2_ext[P2_W-1:0] = p2_m2[s*P2_W+:P2_W];
        jp0_ext[J_W+P0_W-1:0] = jp0_m2[s*(J_W+P0_W)+:J_W+P0_W];
        p1_ext[P1_W-1:0] = p1_m2[s*P1_W+:P1_W];
      end

      assign sq_lo_term = sq_lo_ext << 4;
      assign sq_hi_term = sq_hi_ext << 20;
      assign jp1_term   = jp1_ext << 3;
      assign p2_term    = p2_ext;
      assign jp0_term   = jp0_ext << 2;
      assign p1_term    = p1_ext;
      assign b2_sum     = sq_lo_term + sq_hi_term + jp1_term + p2_term;

      always @(posedge clk) begin
        b0_m3[s*P0_W+:P0_W] <= p0_m2[s*P0_W+:P0_W];
        b1_m3[s*B1_W+:B1_W] <= jp0_term + p1_term;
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
  reg [SETS*S0_W-1:0] s0_f1;
  reg [SETS*S1_W-1:0] s1_f1;
  reg [SETS*S2_W-1:0] s2_f1;
  reg [SCNT_W-1:0] nb_f1;
  reg [SCNT_W-1:0] ns_f1;
  reg [PIXEL_W-1:0] pk_f1;
  reg [COORD_W-1:0] v_f1;
  reg [VSQ_W-1:0] vsq_f1;
  reg [TCOL_W-1:0] col_f1;
  reg [TILE_IDX_W-1:0] tile_f1;
  reg first_line_f1;
  reg last_line_f1;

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

  // F2 AND F3 FOLD PRODUCTS
  // The products v S0, v S1 and v^2 S0 take two cycles, and the segment sums
  // are delayed to meet them at F3.
  reg [SETS*S0_W-1:0] s0_f2;
  reg [SETS*S1_W-1:0] s1_f2;
  reg [SETS*S2_W-1:0] s2_f2;
  reg [SETS*S0_W-1:0] s0_f3;
  reg [SETS*S1_W-1:0] s1_f3;
  reg [SETS*S2_W-1:0] s2_f3;
  reg [SCNT_W-1:0] nb_f2;
  reg [SCNT_W-1:0] ns_f2;
  reg [PIXEL_W-1:0] pk_f2;
  reg [SCNT_W-1:0] nb_f3;
  reg [SCNT_W-1:0] ns_f3;
  reg [PIXEL_W-1:0] pk_f3;
  reg [TCOL_W-1:0] col_f2;
  reg [TCOL_W-1:0] col_f3;
  reg [TCOL_W-1:0] col_f4;
  reg [TILE_IDX_W-1:0] tile_f2;
  reg [TILE_IDX_W-1:0] tile_f3;
  reg [TILE_IDX_W-1:0] tile_f4;
  reg first_line_f2;
  reg first_line_f3;
  reg first_line_f4;
  reg last_line_f2;
  reg last_line_f3;
  reg last_line_f4;

  always @(posedge clk) begin
    s0_f2         <= s0_f1;
    s1_f2         <= s1_f1;
    s2_f2         <= s2_f1;
    s0_f3         <= s0_f2;
    s1_f3         <= s1_f2;
    s2_f3         <= s2_f2;
    nb_f2         <= nb_f1;
    ns_f2         <= ns_f1;
    pk_f2         <= pk_f1;
    nb_f3         <= nb_f2;
    ns_f3         <= ns_f2;
    pk_f3         <= pk_f2;
    col_f2        <= col_f1;
    col_f3        <= col_f2;
    col_f4        <= col_f3;
    tile_f2       <= tile_f1;
    tile_f3       <= tile_f2;
    tile_f4       <= tile_f3;
    first_line_f2 <= first_line_f1;
    first_line_f3 <= first_line_f2;
    first_line_f4 <= first_line_f3;
    last_line_f2  <= last_line_f1;
    last_line_f3  <= last_line_f2;
    last_line_f4  <= last_line_f3;
  end

  // F3 AND F4 BAND ACCUMULATORS
  // The read at F3 and the write at the end of F4 never meet another fold of
  // the same column, because segment closes are at least 16 cycles apart.
  wire [SETS*SET_W-1:0] band_sets;
  wire [CNT_W-1:0] band_nb;
  wire [CNT_W-1:0] band_ns;
  wire fold_write_f4 = fold_valid[3];

  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set_fold
      wire [  VS0_W-1:0] vs0_f3;
      wire [  VS1_W-1:0] vs1_f3;
      wire [VSQS0_W-1:0] vsqs0_f3;

      hbd_moments_mul #(
          .A_W(COORD_W),
          .B_W(S0_W)
      ) u_mul_vs0 (
          .clk  (clk),
          .mul_a(v_f1),
          .mul_b(s0_f1[s*S0_W+:S0_W]),
          .mul_p(vs0_f3)
      );

      hbd_moments_mul #(
          .A_W(COORD_W),
          .B_W(S1_W)
      ) u_mul_vs1 (
          .clk  (clk),
          .mul_a(v_f1),
          .mul_b(s1_f1[s*S1_W+:S1_W]),
          .mul_p(vs1_f3)
      );

      hbd_moments_mul #(
          .A_W(VSQ_W),
          .B_W(S0_W)
      ) u_mul_vsqs0 (
          .clk  (clk),
          .mul_a(vsq_f1),
          .mul_b(s0_f1[s*S0_W+:S0_W]),
          .mul_p(vsqs0_f3)
      );

      hbd_moments_acc #(
          .W   (M00_W),
          .IN_W(S0_W)
      ) u_m00 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(s0_f3[s*S0_W+:S0_W]),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M00_LSB+:M00_W])
      );

      hbd_moments_acc #(
          .W   (M10_W),
          .IN_W(S1_W)
      ) u_m10 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(s1_f3[s*S1_W+:S1_W]),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M10_LSB+:M10_W])
      );

      hbd_moments_acc #(
          .W   (M10_W),
          .IN_W(VS0_W)
      ) u_m01 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(vs0_f3),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M01_LSB+:M10_W])
      );

      hbd_moments_acc #(
          .W   (M20_W),
          .IN_W(S2_W)
      ) u_m20 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(s2_f3[s*S2_W+:S2_W]),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M20_LSB+:M20_W])
      );

      hbd_moments_acc #(
          .W   (M20_W),
          .IN_W(VS1_W)
      ) u_m11 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(vs1_f3),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M11_LSB+:M20_W])
      );

      hbd_moments_acc #(
          .W   (M20_W),
          .IN_W(VSQS0_W)
      ) u_m02 (
          .clk     (clk),
          .f3_col  (col_f3),
          .f3_first(first_line_f3),
          .f3_value(vsqs0_f3),
          .f4_write(fold_write_f4),
          .f4_col  (col_f4),
          .f4_first(first_line_f4),
          .f4_sum  (band_sets[s*SET_W+SET_M02_LSB+:M20_W])
      );
    end
  endgenerate

  hbd_moments_acc #(
      .W   (CNT_W),
      .IN_W(SCNT_W)
  ) u_nbright (
      .clk     (clk),
      .f3_col  (col_f3),
      .f3_first(first_line_f3),
      .f3_value(nb_f3),
      .f4_write(fold_write_f4),
      .f4_col  (col_f4),
      .f4_first(first_line_f4),
      .f4_sum  (band_nb)
  );

  hbd_moments_acc #(
      .W   (CNT_W),
      .IN_W(SCNT_W)
  ) u_nsat (
      .clk     (clk),
      .f3_col  (col_f3),
      .f3_first(first_line_f3),
      .f3_value(ns_f3),
      .f4_write(fold_write_f4),
      .f4_col  (col_f4),
      .f4_first(first_line_f4),
      .f4_sum  (band_ns)
  );

  // band peak
  wire [TILES_X_MAX*PIXEL_W-1:0] band_pk_flat;
  reg [PIXEL_W-1:0] pk_f4;
  wire [PIXEL_W-1:0] band_pk_read = band_pk_flat[col_f3*PIXEL_W+:PIXEL_W];

  always @(posedge clk) begin
    pk_f4 <= first_line_f3 ? pk_f3 : max2(band_pk_read, pk_f3);
  end

  genvar c;
  generate
    for (c = 0; c < TILES_X_MAX; c = c + 1) begin : g_col_peak
      reg [PIXEL_W-1:0] col_pk;

      always @(posedge clk) begin
        if (fold_write_f4 && (col_f4 == c)) begin
          col_pk <= pk_f4;
        end
      end

      assign band_pk_flat[c*PIXEL_W+:PIXEL_W] = col_pk;
    end
  endgenerate

  // TOKEN EMISSION
  // A slot's tokens leave in order: SOF with its first tile at F3, the tile at
  // F4, the frame's end at F5. A start and a short line on the same beat
  // release that frame at F6. Two slots never emit in the same cycle, because
  // a frame's first tile comes at least 16 beats after its start.
  wire [EVT_W-1:0] evt_f5 = evt_pipe[EVT_F5*EVT_W+:EVT_W];
  wire [EVT_W-1:0] evt_f6 = evt_pipe[EVT_F6*EVT_W+:EVT_W];

  reg sof_sent_q;  // the open frame has sent its SOF token
  reg frame_bank_q;
  reg frame_bank_valid_q;
  reg frame_hist_q;
  reg frame_cp_q;
  reg carry_hist_q;  // flags of released frames, for the next SOF
  reg carry_cp_q;
  reg [CTX_W-1:0] ctx_frame_q;

  wire sof_now = fold_valid[2] && last_line_f3 && !sof_sent_q;
  wire tile_now = fold_write_f4 && last_line_f4;
  wire f5_start = evt_f5[EVT_START];
  wire f5_close = (evt_f5[EVT_ACCEPT] || evt_f5[EVT_DISCARD]) && !f5_start;
  wire f5_end = evt_f5[EVT_DISC_PREV] || f5_close;
  wire eof_now = f5_end && sof_sent_q;
  wire eof_accepted = f5_close && evt_f5[EVT_ACCEPT];
  wire release_f5 = f5_end && !sof_sent_q;
  wire release_f6 = evt_f6[EVT_START] && evt_f6[EVT_DISCARD];
  wire release_now = release_f5 || release_f6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_sent_q         <= 1'b0;
      frame_bank_q       <= 1'b0;
      frame_bank_valid_q <= 1'b0;
      frame_hist_q       <= 1'b0;
      frame_cp_q         <= 1'b0;
      carry_hist_q       <= 1'b0;
      carry_cp_q         <= 1'b0;
    end else begin
      sof_sent_q   <= sof_now || (sof_sent_q && !f5_start && !f5_end);
      carry_hist_q <= (carry_hist_q && !sof_now) || (release_now && frame_hist_q);
      carry_cp_q   <= (carry_cp_q && !sof_now) || (release_now && frame_cp_q);
      if (f5_start) begin
        frame_bank_q       <= evt_f5[EVT_BANK];
        frame_bank_valid_q <= evt_f5[EVT_BANK_VALID];
        frame_hist_q       <= evt_f5[EVT_HIST];
        frame_cp_q         <= evt_f5[EVT_CP];
      end
    end
  end

  // a superseded start copies a newer context here, but such a frame has
  // already ended with no tile and never sends its SOF
  always @(posedge clk) begin
    if (f5_start) begin
      ctx_frame_q <= ctx_new_q;
    end
  end

  // OUTPUT REGISTERS
  reg [MTOK_W-1:0] sof_data;
  reg [MTOK_W-1:0] tile_data;
  reg [MTOK_W-1:0] eof_data;

  always @(*) begin
    sof_data = {MTOK_W{1'b0}};
    sof_data[CTX_W-1:0] = ctx_frame_q;
    sof_data[CTX_HIST_RESET] = ctx_frame_q[CTX_HIST_RESET] || carry_hist_q;
    sof_data[CTX_CLR_PERSIST] = ctx_frame_q[CTX_CLR_PERSIST] || carry_cp_q;

    tile_data = {MTOK_W{1'b0}};
    tile_data[MOM_ALL_LSB+:SET_W] = band_sets[SET_A*SET_W+:SET_W];
    tile_data[MOM_BRIGHT_LSB+:SET_W] = band_sets[SET_B*SET_W+:SET_W];
    tile_data[MOM_NBRIGHT_LSB+:CNT_W] = band_nb;
    tile_data[MOM_NSAT_LSB+:CNT_W] = band_ns;
    tile_data[MOM_PEAK_LSB+:PIXEL_W] = pk_f4;

    eof_data = {MTOK_W{1'b0}};
    eof_data[EOF_ACCEPTED] = eof_accepted;
    eof_data[EOF_BANK] = frame_bank_q;
    eof_data[EOF_BANK_VALID] = frame_bank_valid_q;
    eof_data[EOF_INJECTED] = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mom_valid         <= 1'b0;
      mom_kind          <= TOK_TILE;
      mom_release_valid <= 1'b0;
    end else begin
      mom_valid         <= sof_now || tile_now || eof_now;
      mom_kind          <= sof_now ? TOK_SOF : (tile_now ? TOK_TILE : TOK_EOF);
      mom_release_valid <= release_now;
    end
  end

  always @(posedge clk) begin
    if (sof_now) begin
      mom_tile <= {TILE_IDX_W{1'b0}};
      mom_data <= sof_data;
    end else if (tile_now) begin
      mom_tile <= tile_f4;
      mom_data <= tile_data;
    end else if (eof_now) begin
      mom_tile <= {TILE_IDX_W{1'b0}};
      mom_data <= eof_data;
    end
    mom_release_bank       <= frame_bank_q;
    mom_release_bank_valid <= frame_bank_valid_q;
  end

endmodule
