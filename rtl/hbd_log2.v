// Table-interpolated log2 of an unsigned integer, one result per cycle.
module hbd_log2 #(
    parameter IN_W   = 36,  // up to LOG2_MANT_F + 1
    parameter INT_W  = 6,
    parameter FRAC_W = 34   // below LOG2_SUM_F
) (
    input                     clk,
    input                     rst_n,
    input                     in_valid,
    input  [        IN_W-1:0] in_x,
    output                    out_valid,
    output [INT_W+FRAC_W-1:0] out_y
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = $clog2(IN_W);
  localparam integer LIMB_W = 16;
  localparam integer PP_W = 2 * LIMB_W;
  localparam integer C1T_W = LOG2_C1_W + LOG2_T_W;  // exact c1 * t
  localparam integer C1T_SHIFT = LOG2_C1_F + LOG2_T_W - LOG2_SUM_F;
  localparam integer C1T_KEEP = C1T_W - C1T_SHIFT;
  localparam integer C2D_SHIFT = LOG2_C2_F + LOG2_SQ_W - LOG2_SUM_F;
  localparam integer C2D_KEEP = LOG2_C2_W + LOG2_SQ_W - C2D_SHIFT;
  localparam integer SUM_W = LOG2_SUM_F + 1;  // the sum lies in [0, 2)
  localparam integer ROUND_BIT = LOG2_SUM_F - FRAC_W - 1;
  localparam integer TOP_EXP = IN_W - 1;

  // The multiplies below take c1 and t as two 16-bit limbs each, and the
  // table rounds once at the output LSB. Other widths stop elaboration on
  // this missing module.
  generate
    if (IN_W > LOG2_MANT_F + 1 || FRAC_W >= LOG2_SUM_F || LOG2_C1_W > PP_W || LOG2_T_W > PP_W
        || CNT_W > INT_W) begin : g_width_check
      hbd_log2_unsupported_width u_width_check ();
    end
  endgenerate

  // VALID PIPELINE
  reg [LOG2_LAT-1:0] log_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid <= {LOG2_LAT{1'b0}};
    end else begin
      log_valid <= {log_valid[LOG2_LAT-2:0], in_valid};
    end
  end

  // S1 INPUT REGISTER
  reg [IN_W-1:0] log_x_s1;

  always @(posedge clk) begin
    log_x_s1 <= in_x;
  end

  // S2 NORMALIZE
  wire [CNT_W-1:0] log_count;
  /* verilator lint_off UNUSEDSIGNAL */  // the leading one is implicit
  wire [IN_W-1:0] log_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [INT_W-1:0] log_count_ext;
  reg [LOG2_MANT_F-1:0] log_mant;

  /* verilator lint_off PINCONNECTEMPTY */  // the input is never zero
  hbd_lzc #(
      .W (IN_W),
      .CW(CNT_W)
  ) u_lzc (
      .in_x     (log_x_s1),
      .out_count(log_count),
      .out_zero ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hbd_norm #(
      .W (IN_W),
      .CW(CNT_W)
  ) u_norm (
      .in_x    (log_x_s1),
      .in_shift(log_count),
      .out_x   (log_norm)
  );

  always @(*) begin
    log_count_ext = {INT_W{1'b0}};
    log_count_ext[CNT_W-1:0] = log_count;
    log_mant = {LOG2_MANT_F{1'b0}};
    log_mant[LOG2_MANT_F-1-:IN_W-1] = log_norm[IN_W-2:0];
  end

  reg [INT_W-1:0] log_int_s2;
  reg [LOG2_MANT_F-1:0] log_mant_s2;

  always @(posedge clk) begin
    log_int_s2  <= TOP_EXP[INT_W-1:0] - log_count_ext;
    log_mant_s2 <= log_mant;
  end

  // S3 TABLE
  wire [LOG2_ROM_W-1:0] log_word;

  hbd_log2_rom u_rom (
      .in_index(log_mant_s2[LOG2_MANT_F-1-:LOG2_SEG_W]),
      .out_word(log_word)
  );

  reg [INT_W-1:0] log_int_s3;
  reg [LOG2_T_W-1:0] log_t_s3;
  reg [LOG2_C0_W-1:0] log_c0_s3;
  reg [LOG2_C1_W-1:0] log_c1_s3;
  reg [LOG2_C2_W-1:0] log_c2_s3;

  always @(posedge clk) begin
    log_int_s3 <= log_int_s2;
    log_t_s3   <= log_mant_s2[LOG2_T_W-1:0];
    log_c0_s3  <= log_word[LOG2_C0_LSB+:LOG2_C0_W];
    log_c1_s3  <= log_word[LOG2_C1_LSB+:LOG2_C1_W];
    log_c2_s3  <= log_word[LOG2_C2_LSB+:LOG2_C2_W];
  end

  // S4 PRODUCTS
  // c1 * t from four 16x16 partial products, and t^2 from the top bits of t.
  reg [PP_W-1:0] log_c1_pad;
  reg [PP_W-1:0] log_t_pad;
  reg [SUM_W-1:0] log_c0_ext;
  wire [LOG2_SQ_W-1:0] log_t_top = log_t_s3[LOG2_T_W-1-:LOG2_SQ_W];
  /* verilator lint_off UNUSEDSIGNAL */  // the low half of t^2 is dropped
  wire [2*LOG2_SQ_W-1:0] log_square = log_t_top * log_t_top;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    log_c1_pad = {PP_W{1'b0}};
    log_c1_pad[LOG2_C1_W-1:0] = log_c1_s3;
    log_t_pad = {PP_W{1'b0}};
    log_t_pad[LOG2_T_W-1:0] = log_t_s3;
    log_c0_ext = {SUM_W{1'b0}};
    log_c0_ext[LOG2_C0_W-1:0] = log_c0_s3;
  end

  reg [INT_W-1:0] log_int_s4;
  reg [PP_W-1:0] log_pp_ll_s4;
  reg [PP_W-1:0] log_pp_lh_s4;
  reg [PP_W-1:0] log_pp_hl_s4;
  reg [PP_W-1:0] log_pp_hh_s4;
  reg [LOG2_SQ_W-1:0] log_tsq_s4;
  reg [SUM_W-1:0] log_c0_s4;
  reg [LOG2_C2_W-1:0] log_c2_s4;

  always @(posedge clk) begin
    log_int_s4   <= log_int_s3;
    log_pp_ll_s4 <= log_c1_pad[0+:LIMB_W] * log_t_pad[0+:LIMB_W];
    log_pp_lh_s4 <= log_c1_pad[0+:LIMB_W] * log_t_pad[LIMB_W+:LIMB_W];
    log_pp_hl_s4 <= log_c1_pad[LIMB_W+:LIMB_W] * log_t_pad[0+:LIMB_W];
    log_pp_hh_s4 <= log_c1_pad[LIMB_W+:LIMB_W] * log_t_pad[LIMB_W+:LIMB_W];
    log_tsq_s4   <= log_square[2*LOG2_SQ_W-1-:LOG2_SQ_W];
    log_c0_s4    <= log_c0_ext + ({{(SUM_W - 1) {1'b0}}, 1'b1} << ROUND_BIT);
    log_c2_s4    <= log_c2_s3;
  end

  // S5 LINEAR AND SQUARE TERMS
  // The outer partial products do not overlap and share one row.
  wire [2*PP_W-1:0] log_row0 = {log_pp_hh_s4, log_pp_ll_s4};
  wire [2*PP_W-1:0] log_row1 = {{LIMB_W{1'b0}}, log_pp_lh_s4, {LIMB_W{1'b0}}};
  wire [2*PP_W-1:0] log_row2 = {{LIMB_W{1'b0}}, log_pp_hl_s4, {LIMB_W{1'b0}}};
  wire [2*PP_W-1:0] log_row_sum = log_row0 ^ log_row1 ^ log_row2;
  wire [2*PP_W-1:0] log_row_carry = {
    (log_row0[2*PP_W-2:0] & log_row1[2*PP_W-2:0])
        | (log_row0[2*PP_W-2:0] & log_row2[2*PP_W-2:0])
        | (log_row1[2*PP_W-2:0] & log_row2[2*PP_W-2:0]),
    1'b0
  };
  // Bits below the kept part only carry, and bits above it are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*PP_W-1:0] log_c1t = log_row_sum + log_row_carry;
  wire [LOG2_C2_W+LOG2_SQ_W-1:0] log_c2d = log_c2_s4 * log_tsq_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [INT_W-1:0] log_int_s5;
  reg [C1T_KEEP-1:0] log_c1t_s5;
  reg [C2D_KEEP-1:0] log_c2d_s5;
  reg [SUM_W-1:0] log_c0_s5;

  always @(posedge clk) begin
    log_int_s5 <= log_int_s4;
    log_c1t_s5 <= log_c1t[C1T_SHIFT+:C1T_KEEP];
    log_c2d_s5 <= log_c2d[C2D_SHIFT+:C2D_KEEP];
    log_c0_s5  <= log_c0_s4;
  end

  // S6 SUM AND CLAMP
  // c0 + c1 t - c2 t^2 in carry-save form, where the +1 of the negated term
  // fills the empty LSB of the carry row. A sum of 1.0 or more, from inputs
  // just below a power of two, clamps to the largest fraction so that the
  // integer part stays floor(log2 x).
  wire [SUM_W-1:0] log_term0 = log_c0_s5;
  wire [SUM_W-1:0] log_term1 = {{(SUM_W - C1T_KEEP) {1'b0}}, log_c1t_s5};
  wire [SUM_W-1:0] log_term2 = ~{{(SUM_W - C2D_KEEP) {1'b0}}, log_c2d_s5};
  wire [SUM_W-1:0] log_term_sum = log_term0 ^ log_term1 ^ log_term2;
  wire [SUM_W-1:0] log_term_carry = {
    (log_term0[SUM_W-2:0] & log_term1[SUM_W-2:0])
        | (log_term0[SUM_W-2:0] & log_term2[SUM_W-2:0])
        | (log_term1[SUM_W-2:0] & log_term2[SUM_W-2:0]),
    1'b1
  };
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the output LSB only carry
  wire [SUM_W-1:0] log_sum = log_term_sum + log_term_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FRAC_W-1:0] log_frac = log_sum[SUM_W-1] ? {FRAC_W{1'b1}} : log_sum[LOG2_SUM_F-1-:FRAC_W];

  reg [INT_W+FRAC_W-1:0] log_y_s6;

  always @(posedge clk) begin
    log_y_s6 <= {log_int_s5, log_frac};
  end

  assign out_valid = log_valid[LOG2_LAT-1];
  assign out_y     = log_y_s6;

endmodule
