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
  localparam integer VSQ_W = 2 * COORD_W;
  localparam integer SCNT_W = COORD_W + 1;  // pixels of a segment

  localparam integer VS0_W = COORD_W + S0_W;
  localparam integer VS1_W = COORD_W + S1_W;
  localparam integer VSQS0_W = VSQ_W + S0_W;

  // EVENT WORD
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
  input [ING_BEAT_W-1:0] ing_beat;  // pixel fields are taken by hbd_moments_beat
  /* verilator lint_on UNUSEDSIGNAL */
  input [CTX_W-1:0] ing_ctx;
  input ing_ctx_valid;

  // TOKEN STREAM
  output reg mom_valid;
  output reg [1:0] mom_kind;
  output reg [TILE_IDX_W-1:0] mom_tile;
  output reg [MTOK_W-1:0] mom_data;
  output reg mom_release_valid;
  output reg mom_release_bank;
  output reg mom_release_bank_valid;

  function [PIXEL_W-1:0] max2;
    input [PIXEL_W-1:0] a;
    input [PIXEL_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // BEAT SUMS AND SEGMENT CLOSE (M1 TO F1)
  wire [SETS*S0_W-1:0] s0_f1;
  wire [SETS*S1_W-1:0] s1_f1;
  wire [SETS*S2_W-1:0] s2_f1;
  wire [SCNT_W-1:0] nb_f1;
  wire [SCNT_W-1:0] ns_f1;
  wire [PIXEL_W-1:0] pk_f1;
  wire [COORD_W-1:0] v_f1;
  wire [VSQ_W-1:0] vsq_f1;
  wire [TCOL_W-1:0] col_f1;
  wire [TILE_IDX_W-1:0] tile_f1;
  wire first_line_f1;
  wire last_line_f1;
  wire fold_f1;

  hbd_moments_beat #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_beat (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_beat_valid(ing_beat_valid),
      .ing_beat      (ing_beat),
      .seg_close     (fold_f1),
      .s0_f1         (s0_f1),
      .s1_f1         (s1_f1),
      .s2_f1         (s2_f1),
      .nb_f1         (nb_f1),
      .ns_f1         (ns_f1),
      .pk_f1         (pk_f1),
      .v_f1          (v_f1),
      .vsq_f1        (vsq_f1),
      .col_f1        (col_f1),
      .tile_f1       (tile_f1),
      .first_line_f1 (first_line_f1),
      .last_line_f1  (last_line_f1)
  );

  // CONTROL PIPELINE
  // Frame events travel beside the beats, so that they reach the token
  // stage in beat order with the folds.
  reg fold_f2;
  reg fold_f3;
  reg fold_f4;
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
      fold_f2  <= 1'b0;
      fold_f3  <= 1'b0;
      fold_f4  <= 1'b0;
      evt_pipe <= {(EVT_STAGES * EVT_W) {1'b0}};
    end else begin
      fold_f2  <= fold_f1;
      fold_f3  <= fold_f2;
      fold_f4  <= fold_f3;
      evt_pipe <= {evt_pipe[(EVT_STAGES-1)*EVT_W-1:0], evt_m0};
    end
  end

  always @(posedge clk) begin
    if (ing_ctx_valid) begin
      ctx_new_q <= ing_ctx;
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
  wire fold_write_f4 = fold_f4;

  genvar s;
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

  wire sof_now = fold_f3 && last_line_f3 && !sof_sent_q;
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

  // A superseded start copies a newer context here, but such a frame has
  // already ended with no tile and never sends its SOF.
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
